.. ============================================================================
.. index.rst : documentation contents
.. ============================================================================

###############
Dardanelles-SUL
###############

Dardanelles-SUL is a 400 Gb/s memory-semantic scale-up link controller with 1024-bit AXI5
ports, a CRC-protected 128-byte flit link with go-back-N replay, and an in-band management agent.
Its documents are listed in the following table. The register map (registers.rst) is included
in the interface specification, and the C register header is sw/dsl_regs.h.

==============================================  =================================================
Document                                        Contents
==============================================  =================================================
`Interface Specification <interface.html>`_     Ports, formats, link and transaction behaviour,
                                                ordering, budgets, reset, management, registers
`Register Map <interface.html#register-map>`_   Register table, fields, access types, APB and
                                                management port rules (registers.rst, included
                                                in the Interface Specification)
`Design Description <design.html>`_             Storage and pipelines of the data-path units, macros,
                                                flops, cells, timing before placement, layout
                                                partitions and port budgets
`Design Review <design_review.html>`_           Review findings, fixes and covering tests
`Protocol Models <models.html>`_                Model-checking results and the rules they decided
`Verification <verification.html>`_             Test plan, results and what was not run
`README <../README.md>`_                        Features, repository layout, build and test
                                                targets, measured results
`Common Primitives <../rtl/common/README.md>`_  RAM and register-file wrappers, FIFO, register
                                                slice, CRC-32, reset synchronizer, arbiter and
                                                index allocator shared by every unit
==============================================  =================================================
