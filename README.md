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
- 256 read and 256 write tags, a 64 KB reorder SRAM and per-ID order across any number of peers,
  separate read and write intake, tag timeout and quarantine, and a link-loss abort that completes
  every outstanding tag within a programmed bound.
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
| `doc/`   | Interface specification with the register map, design description, design review, protocol models, test plan (`doc/index.rst` lists them) |
| `model/` | rumur models of the replay protocol, the handshake, the tx_rply pipeline and ownership |
| `syn/`   | OpenROAD flow configuration for ASAP7, constraints, unit (`syn/units`) and partition (`syn/parts`) configurations, Yosys elaboration script |
| `sw/`    | C register header |

## Build and test

The tools are Verilator 5, Yosys with `read_slang`, slang, SymbiYosys with its solvers, Icarus
Verilog, Python 3.11 with the packages in `dv/requirements.txt`, rumur for the models, and the
OpenROAD flow for synthesis and layout.

The test command is:

```
make ci
```

It runs `lint`, `elab`, `coverage` (every unit and top-level test on builds with line, branch
and user coverage, in place of the plain `test` run), `xreset` (the RTL started from X in
Icarus), `formal` and `mutants`, about 40 minutes on 8 cores. `.ci/run` installs the packages and runs
the same command. Other targets are `test` (the same tests without coverage), `model` (rumur,
outside CI), `synth` (full design, flop count and timing before placement, about 50 minutes),
`synth-units` (one unit or partition alone, `UNITS=`), `synth-parts` (every layout partition
alone), `pnr` (layout of every partition in `PARTITIONS`, judged by `scripts/pnr_check.py`),
`netlist-xreset` and `netlist-test` (the synthesized netlist of `make synth` from X in Icarus,
and in the two-instance bench) and `equiv` (the netlist of each unit laid out whole against its
RTL).

## Results

The figures below were measured by the targets named. Cycle counts are of the 480 MHz clock.

| Figure | Requirement | Measured | Target that measured it |
|---|---|---|---|
| Idle latency, AXI AR to first flit at the PCS | at most 14 cycles | 13 cycles | `make coverage` (`target_idle_latency`) |
| Idle latency, inbound flit to local AR | at most 14 cycles | 12 cycles | `make coverage` (`target_idle_latency`) |
| Streaming 256-byte writes, payload of flit bandwidth | at least 85% | 88.0% | `make coverage` (`target_write_stream`) |
| 256-byte reads at a 1.2 us peer round trip, payload of link bandwidth | at least 80% | 86.4% | `make coverage` (`target_read_stream`) |
| Flip-flops outside SRAM macros, whole design | at most 85,000 | 69,870 (595,494 cells) | `make synth` |
| Worst setup slack before placement, whole design, slow corner | at least 520 ps (a quarter of the cycle) | 675.9 ps (dsl_rx_unpk parse position into its malformed-message flag); the credit loop leaves 924.8 ps | `make synth` |
| RTL lines and branches covered, whole design and every unit | at least 90% | 99.7% of lines and 99.1% of branches; every unit at least 95.8% of lines and 91.8% of branches (dsl_lnk lowest) | `make coverage` (in `make ci`) |
| Cover points of the test plan | every one hit | 170 of 170 hit | `make coverage` |
| Formal proofs | every one passes, bounded ones state their depth | 13 jobs pass: 8 unbounded (among them the completion of every tag marked at a loss, per tag class), 4 bounded (link 21 cycles, link between two ends 20, tags 10 from reset, dsl_ib_exe as a unit 11 from reset), 1 reachability job | `make formal` (in `make ci`) |
| Control outputs after reset from X, RTL in Icarus | all known | all known | `make xreset` (in `make ci`) |
| Control outputs after reset from X, synthesized netlist in Icarus | all known | all 16 known for 2,600 cycles on the 595,494-cell netlist of the whole design (RTL before the partition port work); the run without reset fails at cycle 0 as required; 42 min, 6.5 GB peak | `make netlist-xreset` |
| rw_directed with the synthesized netlist as instance a | passes | no result: the Verilator build passes 10 GB, also one unit at a time (dsl_tx_pack alone passed 11 GB) | `make netlist-test` |
| Netlist of each unit laid out whole equal to its RTL | proved | on netlists of the RTL before this release's unit changes: proved for dsl_lnk, dsl_crd, dsl_mgt and dsl_ob_axi, each with a changed netlist found different; undecided: dsl_rx_chk (769 s, 1,806 of 8,776 flops left), dsl_tx_rply (not finished in 1,500 s) | `make equiv` |
| Protocol models (replay, handshake with restarting rounds, tx_rply pipeline, ownership) and their failing variants | no error, no deadlock, each model under 5 minutes | pass, variants fail as expected; the slowest model 202 s on a loaded machine | `make model` |
| Mutants (deliberate one-line faults) | every one killed, at most two waived | 44 rows: 42 killed, 2 waived (M008 left the table with its line) | `make mutants` (in `make ci`) |
| Layout of every unit or partition | routed, no DRC, no negative setup slack at WC or hold slack at BC | not met: dsl_tx_rply attempted three times, the third globally routed with 255.3 ps setup slack at WC and -0.08 ps hold slack at BC, detailed routing not finished; no other partition run (see below) | `make pnr` |

The read stream is measured with QUARANTINE at 400 cycles, so that the reset quarantine ends
before the measurement window opens.

The flops, cells and worst setup slack before placement of each unit alone are given below,
with the unit budgets of the architecture. The slack was taken at the slow corner with the port
budgets of `syn/constraints.sdc` (section Timing closure and layout of the Design Description),
on the RTL of this release. The whole-design figures above (`make synth`) are of the RTL before
the partition port work and were not run again.

| Unit | Budget | Flops | Cells | Slack (ps) | Target |
|---|---|---|---|---|---|
| dsl_ob_axi | 9,000 | 8,856 | 50,386 | 586.2 | `make synth-units` |
| dsl_ob_trk | 12,000 | 11,950 | see partitions | see partitions | `make synth-units` |
| dsl_tx_pack | 11,000 | 10,080 | 146,416 | -48.8 | `make synth-units` |
| dsl_tx_rply | 8,000 | 6,533 | 41,467 | 571.5 | `make synth-units` |
| dsl_rx_chk | 4,500 | 4,388 | 23,280 | 684.0 | `make synth-units` |
| dsl_rx_unpk | 7,000 | 6,975 | 110,642 | 690.5 | `make synth-units` |
| dsl_ib_exe | 12,000 | 11,907 | 68,586 | 507.2 | `make synth-units` |
| dsl_mgt | 2,500 | 1,838 | 9,690 | 518.8 | `make synth-units` |
| dsl_csr | 8,000 | 7,777 | 72,556 | 652.5 | `make synth-units` |
| dsl_lnk and dsl_crd | 1,000 | 317 | 3,668 | 529.6 (dsl_crd), 626.4 (dsl_lnk) | `make synth-units` |
| Sum of the units | 75,000 | 70,621 | | | |

The partitions that were timed alone with their budgets are given below. Each figure is the
worst setup slack before placement at the slow corner.

| Partition | Cells | Flops | Slack (ps) | Worst path | Target |
|---|---|---|---|---|---|
| dsl_ob_trk_tags (read and write tags) | 24,865 | 2,641 | 207.0 | `fresh_active_q` to the `alloc_tag` output | `make synth-units UNITS=dsl_ob_trk_tags` |
| dsl_ob_trk_part_core | 26,763 | 6,668 | 95.1 | the clock passed to the cut tag instances, timed as data; since excluded in `syn/constraints.sdc`, next the `pre_id` output at 384.9 ps | `make synth-units UNITS=dsl_ob_trk_part_core` |
| dsl_ib_exe contexts (u_ctx as a module) | 28,068 | 5,727 | -13.4 | `fill_bucket` through the same-cycle list append into the done queue | module alone, as `make synth-units` |
| dsl_ib_exe write data (u_wr as a module) | 29,236 | 4,826 | 575.7 | `arr_opcode` to the data SRAM enable | module alone |
| dsl_csr outbound windows (u_ob as a module) | 20,028 | 3,776 | 684.0 | `en_q` to `obw_en` | module alone |
| dsl_rx_unpk parse (u_parse as a module) | 15,860 | 2,106 | 671.2 | stage A body to `cont_body` | module alone |
| dsl_rx_unpk line assembler (request settings) | 33,825 | | 424.3 | `cont_dend` through the window mask into the line register | module alone |
| dsl_rx_unpk mask | 15,598 | | 601.7 | | module alone |
| dsl_rx_unpk management | 13,704 | | 707.2 | | module alone |

The area of each unit in the whole-design synthesis is given below, split into standard cells
and SRAM or register-file macros, in square micrometres rounded to 100.

| Unit | Logic | Macros | Total | Target |
|---|---|---|---|---|
| dsl_ob_axi | 6,800 | 13,700 | 20,500 | `make synth` |
| dsl_ob_trk | 10,400 | 31,700 | 42,100 | `make synth` |
| dsl_tx_pack | 17,000 | 200 | 17,200 | `make synth` |
| dsl_tx_rply | 6,000 | 11,000 | 17,000 | `make synth` |
| dsl_rx_chk | 3,800 | 0 | 3,800 | `make synth` |
| dsl_rx_unpk | 12,800 | 0 | 12,800 | `make synth` |
| dsl_ib_exe | 9,700 | 34,600 | 44,400 | `make synth` |
| dsl_mgt | 1,400 | 0 | 1,400 | `make synth` |
| dsl_csr | 8,300 | 0 | 8,300 | `make synth` |
| dsl_lnk and dsl_crd | 400 | 0 | 400 | `make synth` |
| Whole design | 76,700 | 91,300 | 168,000 | `make synth` |

The layout attempts are given in the following table. The replay partition (dsl_tx_rply) was
run first because it holds the replay SRAM. Its RTL has not changed since these runs. Setup is
judged at the slow corner (WC) and hold at the fast corner (BC).

| Partition | Cells | Macros | Result | Run time | Target |
|---|---|---|---|---|---|
| dsl_tx_rply, attempt 1 | 41,298 | 4 x fakeram7_256x256 | Stopped in clock tree synthesis: hold repair reached its buffer limit after 9,571 buffers, with -376 ps of hold slack on the replay SRAM write data. The ports were timed from an ideal clock while the macro clock pins were reached about 530 ps (WC) after the clock root, and the two ready outputs ran from inputs without a flop. Both are fixed since (port clock latency in `syn/constraints.sdc`, registered readies). | 56 min to the stop | `make pnr` |
| dsl_tx_rply, attempt 2 | 41,467 | 4 x fakeram7_256x256 | Stopped in the power grid: with a macro halo of 2 um the macro placer left a 1.1 um channel between two replay SRAMs that the grid could not repair (PDN-0179). The halo is 5 um since. | 8 min to the stop | `make pnr` |
| dsl_tx_rply, attempt 3 | 58,048 after global route (8,057 hold buffers in clock tree synthesis, 777 after global route) | 4 x fakeram7_256x256 | Placed, clock tree built and globally routed. After global route: worst setup slack 255.3 ps at WC with no negative path (period limit 1,513.9 ps), worst hold slack -0.08 ps at BC on one `pcs_tx_flit` output, standard-cell area 18,362 um2. Detailed routing left 10,439 violations after its first iteration and had not finished when the run was stopped, so no routed result, DRC count or final slack exists. | 3 h 40 min from the floorplan on (synthesis of attempt 2 reused), on a machine shared with eight other jobs; the router peaked at 20.3 GB | `make pnr` (the flow's `finish` target in the same folder, macro halo 5 um) |

No other partition has been laid out. The configurations of all 20 partitions are in
`syn/units` and `syn/parts` and are listed in `PARTITIONS` of the Makefile (section Partition
configurations of the Design Description). The partitions of the five larger units were not run
because they miss the pre-placement rule (known issues); dsl_ob_axi, dsl_rx_chk, dsl_mgt, dsl_lnk
and dsl_crd meet it or come within 2 ps of it, but were not run, because one layout at a time
fits the memory of this machine and the dsl_tx_rply run held it throughout.

The unit tests of every unit, the pure-Python model tests and the top-level tests in `dv/top`
run under `make coverage` in CI and under `make test`. A top-level test that fails is listed in
`dv/top/status.py`, which pytest runs as a strict expected failure.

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
| Layout not complete | dsl_tx_rply, the replay partition, was attempted three times and has no routed result (best: globally routed, setup 255.3 ps at WC, hold -0.08 ps at BC, detailed routing unfinished with 10,439 violations after its first iteration). The other 19 partitions were not run: the partitions of the five larger units miss the pre-placement rule, and the units laid out whole wait for a machine that can hold more than one layout at a time (the router took 20 GB of 23). |
| Pre-placement rule not met in every partition | The rule asks for 520 ps before placement for each partition alone with its port budgets (`make synth-units`). Missed after two rounds of pipeline work: dsl_tx_pack -48.8 ps (`pack_rply_valid`, which must fall in the first cycle of a loss and so cannot leave a flop without a change in dsl_lnk or dsl_tx_rply) and its internal partition boundaries (the claim leaves the control partition at -790.0 ps, and the rotators still run from a partition input to a partition output; no regrouping of the present instances closes them within about 50,000 cells per partition), dsl_ob_trk_tags 207.0 ps (`alloc_tag` and `alloc_gen` leave through the tag source multiplexer) and 436.1 ps (`dlv_tag`), dsl_ob_trk_part_core 384.9 ps (`pre_id`), the dsl_ib_exe contexts partition -13.4 ps (same-cycle list append into the done queue), dsl_ib_exe 507.2 ps (`exe_csr_fw_rdata`, whose register would add a cycle to the firewall access bound of the specification), the dsl_rx_unpk line assembler 424.3 ps (`cont_dend` into the line register) and dsl_mgt 518.8 ps (measured before its last change). |
| dsl_csr Registers partition above the partition size | 52,594 cells against about 50,000, after the outbound window read multiplexers moved into it. |
| Local errors after reset wait for the reset quarantine | A piece that fails locally (DECERR, or SLVERR while the link is down) still takes a tag, so in the first QUARANTINE cycles after reset (4,096 by default) it waits for the quarantine to end. |
| Read tags may use the atomic reserve during quarantine | While a quarantined read tag is ready, a plain read may take one of the four read tags kept for data atomics, so an atomic can then wait behind plain reads. Without it, plain reads deadlocked once every read tag was quarantined. |
| Formal proofs are partial | The link proofs are bounded at 21 cycles (one end) and 20 cycles (two ends), use a stand-in that flags every corrupted flit instead of the CRC, and have no link state machine. The tag proof is bounded at 10 cycles from reset, so tag reuse from the rings is not reached. Completion of every tag marked at a loss is proved per tag class, with the refused sweep cycles S added to the bound, the other class, responses and drops as free inputs, and nothing bounding S. dsl_ib_exe is proved as a unit only to 11 cycles from reset, with its contexts and memories cut free, so slot reuse and the eventual release of every slot are not reached. |
| Register-file area in ob_trk | ob_trk keeps its tag records, generations, order links, per-ID tails and tag rings in 34 fakeregfile_128x64 macros, most of them at a small fraction of their bits. Folding several entries into one macro word would let a write and a read of neighbouring entries meet on one macro address, which the macro returns as unknown. The request queue of tx_pack (6 x 134 bits) likewise takes three fakeregfile_32x46 macros. |
| Lines copied between units | The packer keeps one 2,048-bit response line register and one 2,304-bit request line register, copied from the senders' output registers. dsl_ob_trk registers the response line once more next to its reorder SRAM and the request line in its request register toward the packer, both for timing. |
| Two flop stores over 4 Kbit | The PCS output FIFO of tx_rply (5 x 992 bits) and the W staging of ib_exe (2 x 2304 bits) are read and written every cycle, so they stay in flops; they are listed with the reason in `syn/elab_staging.txt`. |
| A fifth data atomic can wait behind RREADY | Plain reads hold at most 252 read tags, leaving four for data atomics. With RREADY held low and four data atomics waiting for their R beat, a fifth waits for a read tag and the writes behind it on the write intake wait too. |
| Old-epoch flits around a loss | A lock drop in PARAM raises no loss, so PARAM flits of the old epoch already in the output FIFO of dsl_tx_rply are still sent; the peer ignores them, as the handshake model allows. A DATA flit presented at the loss edge is kept and can reach a peer that is still in the old session after this side has dropped its replay copy, as the loss flush is designed. |
| Window mask read per piece | The destination, remote base and mask of the window decided at the handshake are read again for each piece, so a mask rewritten while a burst is split can change its translation. The specification asks software to change a window only while no burst that hits it is being split. |
| Notification corner cases | The notification tid repeats after 256 attaches and 256 detaches. A notification waiting for credit and a management response share one output register, so each can wait for the other, bounded by the four MGT credits. |
| Ack coalescing registers rarely act | Every flit carries the current ack, so ACK_COAL can only place an ack-only flit ahead of new DATA after a cycle with no flit selected. |
| Credits of unparseable messages are not returned | A peer that breaks the message format loses the credit of each unparseable message; conservation holds only for conforming peers. |
| Netlist test and two unit proofs open | `make netlist-xreset` passes on the 595,494-cell netlist of the whole design (RTL before the partition port work), but `make netlist-test` has no result, because Verilator passes 10 GB on the netlist, also one unit at a time (dsl_tx_pack alone passed 11 GB). `make equiv` leaves dsl_rx_chk and dsl_tx_rply, the two units with the flit CRC-32, undecided. |
| Whole-design synthesis not repeated | `make synth` was last run on the RTL before the partition port work (69,870 flops, 675.9 ps). The units were synthesized again alone (`make synth-units`), and their flops sum to 70,621. |
| Model run times | `model/handshake.m` and `model/tx_rply.m` take 130 s and 202 s on a loaded machine, and a variant of the handshake model once reached the five-minute limit under load. The handshake model counts the retrain bound on one side only and allows at most three rounds per retrain, as `doc/models.rst` states. |
| cocotbext-axi write queues | AxiMaster needs write queues of 16 entries to sustain the two-beat write stream; with its default depth of 2 the stream measured 66.7%. |
