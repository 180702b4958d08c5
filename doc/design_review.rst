.. ============================================================================
.. design_review.rst : review findings, fixes and covering tests
.. ============================================================================

#############
Design Review
#############

.. sectnum::

===========================
Architecture review
===========================

The architecture was reviewed before design work. The reviewers took one class of failure each
(ordinary operation, limits and errors with mode changes, and budgets) and worked concrete cases
through the plan. Every finding, its fix and the test or run that covers it are listed in the
following table. A cover marked "not yet written" does not exist in the repository yet.

.. list-table::
   :header-rows: 1
   :widths: 4 34 9 30 23

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 1
     - One side goes UP on the first PARAM flit that acknowledges it and stops sending PARAM, so
       the other side never sees its own acknowledgement and stays in PARAM, held there by
       keepalives. One-way corruption likewise leaves one side UP and the other in PARAM.
     - Critical
     - Link epochs in every CTRL flit, a three-step handshake with repeated PARAM flits, no
       DATA before the peer is known UP, forced loss on a PARAM with a new peer epoch, and acks
       from CTRL flits of the current epochs only. The resume handshake follows the same
       pattern.
     - Handshake model: not yet written. Top-level tests with a lost PARAM or UP flit, a
       one-sided reset shorter than the loss limit and one-way corruption longer than it: not
       yet written.
   * - 2
     - A read request starts in the last quantum of one flit, so its second header quantum and
       a whole second request arrive in the next flit. The receive path, which cannot stall,
       meets two REQ headers in one cycle, loses one and leaks its credit.
     - Critical
     - Three packing rules at both ends and in the switch: a header fits where it starts, at
       most one start and at most one completion per VC per flit. The receiver asserts them.
     - Directed flit sequences at every header position and the receiver's assertion: not yet
       written.
   * - 3
     - A response's tail is replayed after the abort deadline, while its tag has failed and been
       reused. The new read takes the stale data with OKAY. A 4-bit generation also wraps while
       a peer holds a response across its own detach.
     - Critical
     - A response commits at its last quantum against the tag's state, generation and source.
       A commit wins over a timeout or abort in the same cycle. Responses never outlive their
       request's link session, and timed-out or aborted tags wait in a quarantine before reuse.
     - Replay-after-deadline test, late response after timeout, and an assertion that each
       generation completes at most once: not yet written.
   * - 4
     - The request queue is flushed while a write piece is half sent. After re-attach the next
       header is sent with the old data tail, and every later write is shifted by one piece. An
       incomplete write holds an inbound slot for good.
     - Critical
     - A loss resets both directions to a message boundary. Headers and write data are paired by
       line index, started messages are dropped whole, the parser restarts, and incomplete
       inbound slots are freed before free slots are advertised.
     - Loss injected at every cycle offset within a write and within a response: not yet
       written.
   * - 5
     - The network-on-chip interleaves R beats of three IDs. Both staging lines fill with
       incomplete bursts, no burst completes, and a response already started in the packer stops
       all transmission.
     - Critical
     - The manager port requires Read_Interleaving_Disabled, checked by an assertion that RID
       does not change within a burst. A response goes to the packer only when staged whole.
     - RID assertion, and a test with R gaps inside bursts under full transmit load: not yet
       written.
   * - 6
     - A source writes data to one memory channel and then a flag to another with one AWID.
       Under base AXI the flag can be observed first while both B responses return in order.
     - Major
     - The manager port requires Ordered_Write_Observation, stated in the specification.
     - Bound checker that AW issue order per source matches arrival order: not yet written.
   * - 7
     - Peers stream reads from this node, so a response is ready at every message boundary, and
       claim responses and notifications wait until the stream ends.
     - Major
     - Strict priority management, then response, then request. Management is bounded by its
       four credits and one response per request.
     - Saturating inbound reads together with claims and notification retries: not yet
       written.
   * - 8
     - A manager releases the port, the response is lost, a second manager claims, and the
       retried release erases the new claim. The notification table has the same flaw.
     - Major
     - A reset of the port owner or of a notification entry succeeds only for the current owner
       or registrant.
     - Two-manager ownership model with lost responses and retries: not yet written. Top-level
       test of the same sequence: not yet written.
   * - 9
     - A long read waits for tags when the link drops, and its later pieces take tags after the
       abort capture and finish only at the tag timeout. A link that flaps faster than the abort
       bound keeps restarting the abort timer.
     - Major
     - The link state is checked per piece at tag allocation. Each tag keeps its own abort
       deadline, and a later loss never extends it (two abort epochs).
     - Long read across a loss, and a flapping link, both checking the latest completion
       cycle: not yet written.
   * - 10
     - Two staging lines for outbound write data sustain about 44% of flit bandwidth against the
       85% target, and more lines in flops break the 4 Kbit rule.
     - Critical
     - An outbound write memory of 64 lines of data and mask, with headers carrying the line
       index.
     - Write target measured at the top level: not yet written.
   * - 11
     - Write tags held from allocation in a deep queue give 83% at a 1.2 us round trip. Inbound
       slots held until the local B leave the network-on-chip about 19 cycles.
     - Major
     - Write tags are allocated when a piece enters the short request queue. Inbound slots are
       freed at W readout or read issue, with 128 separate contexts. The write target's round
       trip is stated.
     - Write and read targets at the stated round trips: not yet written.
   * - 12
     - 256 flits cover 533 ns against a 530 ns round trip, with no room for the controllers' own
       pipeline and the ack wait, so the link runs at 94%.
     - Major
     - The round trip is defined as the whole loop. The specification itemizes the controller
       share (17 cycles) and the channel allowance (239 cycles). Acks are taken from the header
       ahead of parsing, and an ack-only flit goes out in the first free cycle.
     - Window test at the channel allowance, and the write target: not yet written.
   * - 13
     - Three chained header decodes with length adds take over 3.3 ns in the receive parse
       loop, and the response header had no offset to size its data.
     - Major
     - Every header carries its length in quanta. Next starts for all positions are computed a
       stage ahead, and the packer precomputes head lengths.
     - Synthesis timing of the receive parser and the packer: not yet run.
   * - 14
     - Inbound byte masks, inbound slot headers and per-tag expected sources exceed 4 Kbit but
       were neither memories nor in the flop budget.
     - Major
     - Inbound lines widened to carry the mask, slot headers split between memory and flops,
       and expected sources held in flops as two tables of 2.5 Kbit.
     - Synthesis flop count and a check that no flop array exceeds 4 Kbit: not yet run.
   * - 15
     - A B waits behind an R whose RREADY is low, and a manager that waits for the B before
       taking R deadlocks.
     - Minor
     - Separate deliverable queues for R and B.
     - Test holding RREADY low while B responses are due: not yet written.
   * - 16
     - A stream of small inbound reads takes the firewall memory port every cycle, so software
       never reaches it.
     - Minor
     - A software access takes the port ahead of the next lookup.
     - Firewall updates under a small-read stream: not yet written.

===========================
Specification review
===========================

A second review worked cases through the specification. Its cases are listed in the following
table.

.. list-table::
   :header-rows: 1
   :widths: 4 34 9 30 23

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 1
     - The free-slot counts change between the PARAM flits of one epoch, because slots are freed
       during the handshake. The peer loads whichever count it last saw, and the slots freed in
       between are also returned as credits, so the peer can hold more credits than slots and
       overrun a receive path that cannot stall.
     - Critical
     - The counts are captured once on entry to PARAM and repeated unchanged in every PARAM
       flit of that epoch. Slots freed later are returned through DATA flit credits, and
       returns pending at the capture are cleared.
     - Credit conservation check under slot frees during the handshake: not yet written.
   * - 2
     - A controller is reset and starts again with the epoch it used before. Its peer, still
       UP, takes the new PARAM flits as repeats of the old session and never declares the
       restart.
     - Critical
     - After reset no flit is sent until the PCS has been locked for 2,048 cycles, so a peer
       that is still UP sees no flit for longer than the loss limit and leaves UP first.
     - Top-level reset of one instance in mid-traffic: not yet written.
   * - 3
     - The firewall memory holds undefined contents after reset, so an arbitrary source can be
       granted access before software programs it.
     - Major
     - After reset the hardware writes zero to all 1,024 rows and keeps the link out of UP until
       the sweep has finished.
     - Inbound access right after reset, expecting SLVERR: not yet written.
   * - 4
     - Two reads from one source to one address use their context numbers as ARID and can be
       performed out of order at the target.
     - Major
     - Reads take their ARID from the source, and R data maps back through a FIFO of contexts
       per ARID, so reads of one source are performed in arrival order.
     - Same-source read ordering test at the manager port: not yet written.
   * - 5
     - A tag's age starts at allocation, so a request that waits long in the queue times out
       while its message is still queued, is sent later and can be performed after its
       requester was told it failed.
     - Major
     - The age starts when the packer starts sending the message. A queued request can only be
       completed by the link-loss drop, which also removes its message.
     - Timeout test with the transmitter held by credits or pcs_tx_ready: not yet written.
