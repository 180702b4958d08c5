# Dardanelles-SUL

Dardanelles-SUL is a 400 Gb/s memory-semantic scale-up link controller for AI accelerators.
It joins one scale-up port of an accelerator to a switch: local AXI5 requests that hit an
outbound window are split into messages, packed into 128-byte CRC-protected flits and carried
over a go-back-N link layer to the switch port, and requests from peers are executed into the
local network-on-chip through an AXI5 manager. An in-band management agent answers discovery
and configuration packets. The RTL is Verilog-2005, one clock at 480 MHz, ASAP7 SRAM macros for
every table over 4 Kbit.

## Block diagram

```
   AXI5 subordinate (1024 b)          AXI5 manager (1024 b)            APB4, irq
            |                                  ^                          |
   +--------v--------+               +---------+--------+        +-------v-------+
   |   dsl_ob_axi    |               |    dsl_ib_exe     |        |    dsl_csr    |
   | windows, split, |               | windows, firewall,|        | registers,    |
   | write SRAM      |               | 128 slots, AXI mgr|        | counters, irq |
   +--------+--------+               +----^---------+----+        +-------^-------+
            |                             |         |                     |
   +--------v--------+                    |         |             +-------+-------+
   |   dsl_ob_trk    |<---- responses ----+----+    |             |    dsl_mgt    |
   | tags, reorder,  |                    |    |    |             +--^---------+--+
   | per-ID order    |                    |    |    |                |         |
   +--------+--------+                    |    |    |                |         |
            | requests         responses  |    |    |   management   |         |
   +--------v------------------------------------v---v----------------v---+     |
   |   dsl_tx_pack   (VC queues, packing, credit returns)       dsl_crd   |<----+
   +--------+--------------------------------------------------------------+
            |                                   ^
   +--------v--------+                 +--------+--------+
   |   dsl_tx_rply   |                 |   dsl_rx_unpk   |
   | seq, replay,    |                 | parse, steer    |
   | CRC             |                 +--------^--------+
   +--------+--------+                 +--------+--------+
            |              dsl_lnk     |   dsl_rx_chk    |
            |          (link states)   | CRC, seq, NAK   |
            v                          +--------^--------+
      PCS transmit                         PCS receive
```

## Features

- 1024-bit flits of 128 bytes: a 4-byte header, fifteen 8-byte quanta of body and a CRC-32
  (the zlib polynomial) over bytes 0 to 123, checked and generated in two pipeline stages.
- Link layer with sequence numbers modulo 1024, a 256-flit replay SRAM, cumulative acks carried
  in every header, NAK and timer replay, retrain after a programmed run of replays, link epochs
  and a three-step parameter handshake.
- Three virtual channels (request, response, management) with message credits, strict priority
  management first and responses ahead of requests.
- AXI5 subordinate with 32 outbound windows, split at 256-byte boundaries for INCR and WRAP
  bursts of every size, AtomicStore, AtomicLoad, AtomicSwap and AtomicCompare.
- 256 read and 256 write tags, a 64 KB reorder SRAM and per-ID order across any number of peers.
- Inbound executor with 32 windows, a 1,024-source firewall, 128 outstanding requests and an AXI5
  manager that keeps each source's writes in arrival order.
- Management agent for path- and ID-addressed packets with conditional writes for port ownership,
  and attach and detach notifications to four registered managers, resent until acknowledged.
- APB4 register block with counters and interrupts, and a C register header in `sw/`.

## Repository

| Folder   | Contents |
|----------|----------|
| `rtl/`   | RTL, include files, common primitives, file list `dsl_top.f` (simulation, and synthesis with `SYNTHESIS` defined) |
| `dv/`    | Unit tests, top-level two-instance bench, Python models, bound checkers, mutants |
| `doc/`   | Interface specification, register map, design review, protocol models, test plan |
| `model/` | rumur models of the replay protocol, the handshake, the tx_rply pipeline and ownership |
| `syn/`   | OpenROAD flow configuration for ASAP7, constraints, Yosys elaboration script |
| `sw/`    | C register header |

## Build and test

The tools are Verilator 5, Yosys with `read_slang`, slang, Python 3.11 with the packages in
`dv/requirements.txt`, rumur for the models, and the OpenROAD flow for synthesis and layout.

The test command is:

```
make ci
```

It runs `lint`, `elab`, `test` and `mutants`, about 9 minutes on 8 cores. `.ci/run` installs
the packages and runs the same command.
Other targets are `model` (rumur, outside CI), `synth` (full design, flop count), `pnr` (unit by
unit layout), `coverage` and `formal`. `synth`, `pnr`, `coverage` and `formal` have not been run
to completion in this release, and `formal` has no proofs yet.

## Results

The figures below were measured in simulation by the targets named. Cycle counts are of the
480 MHz clock.

| Figure | Requirement | Measured | Target that measured it |
|---|---|---|---|
| Idle latency, AXI AR to first flit at the PCS | at most 14 cycles | 12 cycles | `make test` (`target_idle_latency`) |
| Idle latency, inbound flit to local AR | at most 14 cycles | 13 cycles | `make test` (`target_idle_latency`) |
| Streaming 256-byte writes, payload of flit bandwidth | at least 85% | 88.0% | `make test` (`target_write_stream`) |
| 256-byte reads at a 1.2 us peer round trip, payload of link bandwidth | at least 80% | 85.8% | `make test` (`target_read_stream`) |
| Protocol models (replay, handshake, tx_rply pipeline, ownership) | no error, no deadlock | pass, 3 min 47 s | `make model` |
| Mutants (30 deliberate one-line faults) | every one killed, at most two waived | 28 killed, 2 waived | `make mutants` |

The unit tests of every unit, the pure-Python model tests and the top-level tests in `dv/top`
run under `make test`. A top-level test that fails is listed in `dv/top/status.py`, which pytest
runs as a strict expected failure; the list is empty in this release.

The bench drives the AXI5 subordinate ports with an AXI5 driver and network-on-chip memory of
its own wherever a test carries atomics, WRAP or FIXED bursts, sparse write strobes or programmed
memory errors, because the cocotbext-axi release served (0.1.28) has no AWATOP signal and derives
write strobes from the address. `rw_directed`, `target_write_stream` and `target_read_stream` use
cocotbext-axi's AxiMaster on `s_axi` and its AxiRam on `m_axi`, while the bench's agents watch
both ports and keep every check. cocotbext-apb drives the registers.

## Known issues

Each item below is a failing test, a missed target, a feature not yet built or a weakness
found by review, with its reason.

| Item | Status and reason |
|---|---|
| Flip-flops over the limit | The requirement is at most 85,000 outside SRAM macros. The stock flow's `synth` target, run by hand on each unit's `syn/units/<unit>.mk` (no project make target wraps this yet), adds up to about 128,600: ob_trk 35,000, ib_exe 32,200, tx_pack 14,900, rx_unpk 12,000, ob_axi 11,300, tx_rply 8,500, csr 8,400, rx_chk 4,400, mgt 1,500, lnk 190, crd 120. `make synth` of the whole design was started and stopped unfinished after an hour in ABC, so the target has not measured it. The largest stores are per-tag state in ob_trk, per-context tables and queues in ib_exe, and full-width two-entry register slices on the 1024-bit and 2048-bit paths. |
| Timing at 480 MHz not shown after placement | The same hand-run synthesis, followed by the flow's floorplan and a timing report at the slow corner before placement, leaves at least 700 ps of the 2,083 ps cycle in every unit (ob_trk 701 ps, tx_pack 733 ps, rx_unpk 760 ps, ib_exe 833 ps, the rest more). No unit was placed or routed, the whole design was not timed, and the credit loop between dsl_crd and tx_pack was timed only unit by unit, so closure at 480 MHz is not shown. |
| Link-loss abort bound, tag quarantine and notifications not built | Specified in `doc/interface.rst` and not in this release. Until the abort is built, outstanding tags after a loss complete only by the tag timeout, so the requirement that every tag completes within the programmed abort bound is not met. |
| Firewall software access can wait | The software access goes ahead of lookups only while fewer than 15 lookups wait; up to 43 cycles of wait were measured under a saturating read stream, where the architecture lets the next lookup wait one cycle. |
| Stray B or R at the manager port is not counted | A B or R with no outstanding transaction is accepted and dropped, but no counter exists for it, while the specification says it is counted. |
| Responses flushed at a loss are not counted | Up to two responses staged in the packer are flushed at a link loss without being counted on the stale-response counter. |
| Mutant M020 is waived without a proof | The fault differs only for a peer that sends a RESUME of the current round while this side is UP, which a conforming peer never does; no test drives such a peer and no equivalence proof was run. |
| Two flop stores over 4 Kbit | The PCS output FIFO of tx_rply (5 x 1024 bits) and the W staging of ib_exe (2 x 2304 bits) are read and written every cycle, so they stay in flops; they are listed with the reason in `syn/elab_staging.txt`. |
| Layout not run | `make pnr` was not run. ob_trk, ib_exe, tx_pack and rx_unpk synthesize to 135,000 to 228,000 cells each, beyond what the flow lays out on these machines in one piece, so they need reduced sizes. Coverage and formal proofs were not run either. |
| Ack coalescing registers rarely act | Every flit carries the current ack, so ACK_COAL can only place an ack-only flit ahead of new DATA after a cycle with no flit selected. |
| Credits of unparseable messages are not returned | A peer that breaks the message format loses the credit of each unparseable message; conservation holds only for conforming peers. |
| Resume can end in a loss | If a side goes UP from RETRAIN while its peer missed the echo and stays in RETRAIN, and the PCS lock drops again, the two sides retrain in different rounds and ignore each other's RESUME flits until RETRAIN_TMO declares a loss. Found with the Python link model; the link recovers through a new PARAM handshake. |
| A long RREADY stall stops writes too | B keeps flowing while RREADY is low, but once all 256 read tags wait for R the next read piece holds the tracker's in-order intake, and later writes queue behind it. |
