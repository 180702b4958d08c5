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
| Idle latency, AXI AR to first flit at the PCS | at most 14 cycles | 13 cycles | `make test` (`target_idle_latency`) |
| Idle latency, inbound flit to local AR | at most 14 cycles | 12 cycles | `make test` (`target_idle_latency`) |
| Streaming 256-byte writes, payload of flit bandwidth | at least 85% | 88.0% | `make test` (`target_write_stream`) |
| 256-byte reads at a 1.2 us peer round trip, payload of link bandwidth | at least 80% | 86.3% | `make test` (`target_read_stream`) |
| Flip-flops outside SRAM macros, whole design | at most 85,000 | 69,870 (595,494 cells) | `make synth` |
| Worst setup slack before placement, whole design, slow corner | at least 520 ps (a quarter of the cycle) | 675.9 ps (dsl_rx_unpk parse position into its malformed-message flag); the credit loop leaves 924.8 ps | `make synth` |
| RTL lines and branches covered, whole design and every unit | at least 90% | 99.6% of lines and 98.8% of branches; every unit at least 95.7% of lines and 91.8% of branches (dsl_lnk lowest) | `make coverage` (in `make ci`) |
| Cover points of the test plan | every one hit | 166 of 167 hit; c_ntf_behind_stall not hit (known issue) | `make coverage` |
| Formal proofs | every one passes, bounded ones state their depth | 10 jobs pass: 6 unbounded, 3 bounded (link 21 cycles, link between two ends 20, tags 10 from reset), 1 reachability job | `make formal` (in `make ci`) |
| Control outputs after reset from X, RTL in Icarus | all known | all known | `make xreset` (in `make ci`) |
| Protocol models (replay, handshake with restarting rounds, tx_rply pipeline, ownership) and their failing variants | no error, no deadlock, each model under 5 minutes | pass, variants fail as expected; the slowest model 202 s on a loaded machine | `make model` |
| Mutants (deliberate one-line faults) | every one killed, at most two waived | 45 rows: 43 killed, 2 waived | `make mutants` (in `make ci`) |
| Layout of every unit or partition | routed, no DRC, no negative setup slack at WC or hold slack at BC | not met: one attempt (dsl_tx_rply), stopped in clock tree synthesis, see below | `make pnr` |

The read stream is measured with QUARANTINE at 400 cycles, so that the reset quarantine ends
before the measurement window opens.

The flops, cells and worst setup slack before placement of each unit alone are given below,
with the unit budgets of the architecture. Except where the row says otherwise, the slack was
taken at the slow corner with every port given 20% of the cycle as external delay, before the
partition port budgets of `syn/constraints.sdc` (section Timing closure and layout of the
Design Description) were introduced. dsl_rx_unpk is 99 flops over its budget, which the
architecture allows because the sum stays under 75,000.

| Unit | Budget | Flops | Cells | Slack (ps) | Target |
|---|---|---|---|---|---|
| dsl_ob_axi | 9,000 | 8,884 | 46,543 | 1,070.5 | `make synth-units` |
| dsl_ob_trk | 12,000 | 11,242 | 78,538 | 746.2 | `make synth-units` |
| dsl_tx_pack | 11,000 | 10,006 | 145,551 | 304.3 | `make synth-units` |
| dsl_tx_rply | 8,000 | 6,533 | 41,467 | 571.5 with the partition port budgets | `make synth-units` |
| dsl_rx_chk | 4,500 | 4,388 | 23,280 | 1,303.1 | `make synth-units` |
| dsl_rx_unpk | 7,000 | 7,099 | 108,643 | 810.2 | `make synth-units` |
| dsl_ib_exe | 12,000 | 11,784 | 72,795 | 718.1 | `make synth-units` |
| dsl_mgt | 2,500 | 1,838 | 9,696 | 907.3 | `make synth-units` |
| dsl_csr | 8,000 | 7,777 | 70,843 | 879.0 | `make synth-units` |
| dsl_lnk and dsl_crd | 1,000 | 317 | 3,376 | 928.7 | `make synth-units` |
| Sum of the units | 75,000 | 69,868 | 600,732 | | |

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
run first because it holds the replay SRAM.

| Partition | Cells | Macros | Result | Run time | Target |
|---|---|---|---|---|---|
| dsl_tx_rply, attempt 1 | 41,298 | 4 x fakeram7_256x256 | Stopped in clock tree synthesis: hold repair reached its buffer limit after 9,571 buffers, with -376 ps of hold slack left on the replay SRAM write data. The ports were then timed from an ideal clock while the macro clock pins were reached about 530 ps (WC) after the clock root, and the unit's two ready outputs ran from inputs without a flop. Both are fixed since (port clock latency in `syn/constraints.sdc`, registered readies), and the partition is rerun next. | 56 min of flow steps to the stop | `make pnr UNITS=dsl_tx_rply` |

No other unit or partition has been laid out. The proposed partitions of the five large units
(each under about 50,000 cells) are listed in the Design Description, and their configurations
are not written yet.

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
| Layout not complete | Only dsl_tx_rply has been attempted, and the attempt stopped in clock tree synthesis (see Results). The five large units are split into proposed partitions of at most about 50,000 cells in the Design Description, but no partition configuration is written and nothing is routed. |
| Pre-placement rule not met everywhere | The rule asks for 520 ps before placement. dsl_tx_pack alone leaves 304 ps, on the response header length through the start decision to `pack_crd_consume`. Only dsl_tx_rply has been timed with the partition port budgets; dsl_ib_exe with them leaves about 430 ps on its 2,048-bit response line output, and the other units are not checked against them. |
| Partition port budgets need registered outputs | The budgets give a partition output two fifths of the cycle and forbid a path from a partition input to a partition output without a flop. dsl_tx_rply meets this; the other units have not been reworked for it. |
| `quarantine_ring_full` fails | With all 256 write tags timed out, `dsl_ob_trk_chk` reports a request to tx_pack dropped or changed while stalled (in the instrumented build, `dsl_tx_pack_chk` reports it withdrawn by its source). The test is a strict expected failure in `dv/top/status.py`; the cause in dsl_ob_trk is not found yet. |
| Local errors after reset wait for the reset quarantine | A piece that fails locally (DECERR, or SLVERR while the link is down) still takes a tag, so in the first QUARANTINE cycles after reset (4,096 by default) it waits for the quarantine to end. |
| Formal proofs are partial | The link proofs are bounded at 21 cycles (one end) and 20 cycles (two ends), use a stand-in that flags every corrupted flit instead of the CRC, and have no link state machine. The tag proof is bounded at 10 cycles from reset, so tag reuse from the rings is not reached. That every marked tag completes after a loss is not proved, only the flush deadline. dsl_ib_exe is proved in its write queue and slot allocator, not as a whole. |
| Cover point not hit | `c_ntf_behind_stall` (a notification waiting behind a stalled management response) is not reached by any test. |
| Register-file area in ob_trk | ob_trk keeps its tag records, generations, order links, per-ID tails and tag rings in 34 fakeregfile_128x64 macros, most of them at a small fraction of their bits. Folding several entries into one macro word would let a write and a read of neighbouring entries meet on one macro address, which the macro returns as unknown. The request queue of tx_pack (6 x 134 bits) likewise takes three fakeregfile_32x46 macros. |
| tx_pack copies each line once | The packer keeps one 2,048-bit response line register and one 2,304-bit request line register, copied from the senders' output registers. ob_trk also registers the response line once more next to its reorder SRAM for timing. |
| rx_unpk over its unit budget | 7,099 flops against 7,000. The remaining savings lengthen paths into the 2048-bit rotators. The sum of the units stays under 75,000. |
| Two flop stores over 4 Kbit | The PCS output FIFO of tx_rply (5 x 992 bits) and the W staging of ib_exe (2 x 2304 bits) are read and written every cycle, so they stay in flops; they are listed with the reason in `syn/elab_staging.txt`. |
| A fifth data atomic can wait behind RREADY | Plain reads hold at most 252 read tags, leaving four for data atomics. With RREADY held low and four data atomics waiting for their R beat, a fifth waits for a read tag and the writes behind it on the write intake wait too. |
| A CTRL flit loaded before a loss still leaves | dsl_lnk keeps a CTRL body that it loaded before a loss until tx_rply takes it, so one PARAM, RESUME or IDLE flit of the old epochs can leave after the loss. The peer ignores or loses on it, as the handshake model allows, but it is not sent by design. |
| Notification corner cases | The notification tid repeats after 256 attaches and 256 detaches. A notification waiting for credit and a management response share one output register, so each can wait for the other, bounded by the four MGT credits. |
| Ack coalescing registers rarely act | Every flit carries the current ack, so ACK_COAL can only place an ack-only flit ahead of new DATA after a cycle with no flit selected. |
| Credits of unparseable messages are not returned | A peer that breaks the message format loses the credit of each unparseable message; conservation holds only for conforming peers. |
| Netlist tests not run | `make netlist-test` (rw_directed with the synthesized netlist as instance a) and `make netlist-xreset` (the netlist from X in Icarus) exist, but neither has given a result on the full 620,000-cell netlist: the Verilator build of the netlist was stopped at 6.4 GB while still translating, and the Icarus run gave no verdict within 14 minutes. Flattening the netlist in Yosys took more than 12 GB. `make equiv` proved the dsl_mgt netlist equal to its RTL in 63 s; the dsl_tx_rply proof stayed undecided after 1,659 s with 1,993 flops unproved, so it is not a pass. |
| Model run times | `model/handshake.m` and `model/tx_rply.m` take 130 s and 202 s on a loaded machine, and a variant of the handshake model once reached the five-minute limit under load. The handshake model counts the retrain bound on one side only and allows at most three rounds per retrain, as `doc/models.rst` states. |
| cocotbext-axi write queues | AxiMaster needs write queues of 16 entries to sustain the two-beat write stream; with its default depth of 2 the stream measured 66.7%. |
