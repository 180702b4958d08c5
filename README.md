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

It runs `lint`, `elab`, `test` and `mutants`, about 30 minutes on 8 cores. `.ci/run` installs
the packages and runs the same command.
Other targets are `model` (rumur, outside CI), `synth` (full design, flop count and timing
before placement, about 50 minutes), `synth-units` (each unit alone), `pnr` (unit by unit
layout), `coverage` and `formal`. `pnr`, `coverage` and `formal` have not been run in this
release, and `formal` has no proofs yet.

## Results

The figures below were measured by the targets named. Cycle counts are of the 480 MHz clock.

| Figure | Requirement | Measured | Target that measured it |
|---|---|---|---|
| Idle latency, AXI AR to first flit at the PCS | at most 14 cycles | 12 cycles | `make test` (`target_idle_latency`) |
| Idle latency, inbound flit to local AR | at most 14 cycles | 11 cycles | `make test` (`target_idle_latency`) |
| Streaming 256-byte writes, payload of flit bandwidth | at least 85% | 88.0% | `make test` (`target_write_stream`) |
| 256-byte reads at a 1.2 us peer round trip, payload of link bandwidth | at least 80% | 86.1% | `make test` (`target_read_stream`) |
| Flip-flops outside SRAM macros, whole design | at most 85,000 | 69,394 | `make synth` |
| Worst setup slack before placement, whole design, slow corner | no negative slack | 254.1 ps, on the credit loop from the packer's start decision into the dsl_crd counters | `make synth` |
| Protocol models (replay, handshake, tx_rply pipeline, ownership) and their failing variants | no error, no deadlock | pass, variants fail as expected, 5 min 48 s | `make model` |
| Mutants (deliberate one-line faults) | every one killed, at most two waived | 45 rows: 43 killed, 2 waived | `make mutants` |

The flops, cells and worst setup slack before placement of each unit alone are given below,
with the unit budgets of the architecture. The slack is taken at the slow corner with every port
given 20% of the cycle as external delay, and the cell counts plan the layout. dsl_rx_unpk is 99
flops over its budget, which the architecture allows because the sum stays under 75,000.

| Unit | Budget | Flops | Cells | Slack (ps) | Target |
|---|---|---|---|---|---|
| dsl_ob_axi | 9,000 | 8,884 | 46,543 | 1,070.5 | `make synth-units` |
| dsl_ob_trk | 12,000 | 11,154 | 91,973 | 84.3 | `make synth-units` |
| dsl_tx_pack | 11,000 | 9,729 | 146,987 | 181.5 | `make synth-units` |
| dsl_tx_rply | 8,000 | 6,513 | 41,467 | 928.5 | `make synth-units` |
| dsl_rx_chk | 4,500 | 4,388 | 23,280 | 1,303.1 | `make synth-units` |
| dsl_rx_unpk | 7,000 | 7,099 | 108,643 | 810.2 | `make synth-units` |
| dsl_ib_exe | 12,000 | 11,827 | 73,782 | 290.3 | `make synth-units` |
| dsl_mgt | 2,500 | 1,710 | 9,385 | 1,084.1 | `make synth-units` |
| dsl_csr | 8,000 | 7,777 | 70,756 | 734.7 | `make synth-units` |
| dsl_lnk and dsl_crd | 1,000 | 311 | 3,383 | 889.3 | `make synth-units` |
| Sum of the units | 75,000 | 69,392 | 616,199 | | |

The unit tests of every unit, the pure-Python model tests and the top-level tests in `dv/top`
run under `make test`. A top-level test that fails is listed in `dv/top/status.py`, which pytest
runs as a strict expected failure. The list is empty in this release.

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
| Layout not run | `make pnr` was not run. tx_pack (147,000 cells), rx_unpk (109,000), ob_trk (92,000), ib_exe (74,000) and csr (71,000) are beyond the about 60,000 cells that the flow lays out on these machines in one piece, so they need reduced sizes, which are not yet defined. Coverage and formal proofs were not run either. |
| Thin timing margin before placement | The whole design leaves 254 ps before placement, on the credit loop from the packer's start decision into the dsl_crd counters. Alone, with 20% of the cycle as external delay on its ports, ob_trk leaves 84 ps (the response-valid input through the tag match into the reorder SRAM address) and tx_pack 182 ps (the same start decision to `pack_crd_consume`). Wires and placement buffering are not in these figures, so closure at 480 MHz after placement is not shown. |
| Register-file area in ob_trk | ob_trk keeps fifteen 256-entry files of 8 to 19 bits in 30 fakeregfile_128x64 macros, 14% of their bits. Folding several entries into one macro word would let a write and a read of neighbouring entries meet on one macro address, which the macro returns as unknown, so it needs read retries that were not designed. The request queue of tx_pack (6 x 134 bits) likewise takes three fakeregfile_32x46 macros. |
| tx_pack copies each line once | The packer keeps one 2,048-bit response line register and one 2,304-bit request line register, copied from the senders' output registers, where the architecture has the receiving unit read the sender's register in place. Reading in place would leave the next SRAM read of the write stream one cycle late and cost a padded flit. |
| rx_unpk over its unit budget | 7,099 flops against 7,000. The two remaining savings lengthen paths into the 2048-bit rotators. The sum of the units stays under 75,000. |
| Two flop stores over 4 Kbit | The PCS output FIFO of tx_rply (5 x 992 bits) and the W staging of ib_exe (2 x 2304 bits) are read and written every cycle, so they stay in flops; they are listed with the reason in `syn/elab_staging.txt`. |
| A fifth data atomic can wait behind RREADY | Plain reads hold at most 252 read tags, leaving four for data atomics. With RREADY held low and four data atomics waiting for their R beat, a fifth waits for a read tag and the writes behind it on the write intake wait too. |
| Responses from far peers across a reset | Generations restart at reset. The specification relies on the quiet period after reset and the loss rule, under which the switch drops the port's messages, so a response still in the fabric beyond the switch port at a reset of this controller could match a new tag. No test drives such a response. |
| Retrain can outlast RETRAIN_TMO | Taking the peer's new round restarts RETRAIN_TMO, so a peer that keeps retraining can hold a side in RETRAIN longer than one RETRAIN_TMO in all. |
| Notification corner cases | The notification tid repeats after 256 attaches and 256 detaches. An APB write of a different nonzero manager into NTF_REG during resends sends the remaining resends to the new manager. A notification waiting for credit and a management response share one output register, so each can wait for the other, bounded by the four MGT credits. |
| Transmit FIFO change not reviewed | The tx_rply change that writes the flit into the output FIFO at header insertion and its CRC two cycles later was written after the storage review and had no independent review. Its checker and the link tests run on it. |
| Ack coalescing registers rarely act | Every flit carries the current ack, so ACK_COAL can only place an ack-only flit ahead of new DATA after a cycle with no flit selected. |
| Credits of unparseable messages are not returned | A peer that breaks the message format loses the credit of each unparseable message; conservation holds only for conforming peers. |
| tx_rply model near its time limit | `model/tx_rply.m` takes about 160 s, and once reached the five-minute limit on a loaded machine. |
| cocotbext-axi write queues | AxiMaster needs write queues of 16 entries to sustain the two-beat write stream; with its default depth of 2 the stream measured 66.7%. |
