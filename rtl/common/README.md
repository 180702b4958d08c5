# Common Primitives

The primitives in this folder are shared by every unit. They run on the one clock `clk`, and those with state that needs a reset take the active-low asynchronous `rst_n`. Every handshake is valid/ready, and a transfer takes place on a rising edge where both are high. Every module except dsl_crc32 and dsl_rst_sync has a bound checker in `dv/checkers/<module>_chk.sv`, and every module has a unit test in `dv/unit/common`.

The modules are listed in the following table.

| Module | Function | Latency |
|---|---|---|
| dsl_ram_1p | One-port SRAM wrapper, behavioral model or ASAP7 macros | Read data 1 cycle after the read |
| dsl_rf_1r1w | One-read one-write register-file wrapper, behavioral model or ASAP7 macros | Read data 1 cycle after the read |
| dsl_fifo | Synchronous FIFO in flops, registered flags | Pop 1 cycle after push |
| dsl_reg_slice | Two-entry register slice, registered ready | 1 cycle |
| dsl_crc32 | Flit CRC-32 over bytes 0 to 123 | 2 cycles |
| dsl_rst_sync | Reset synchronizer | Release after 2 edges |
| dsl_rr_arb | Round-robin arbiter | Grant in the same cycle |
| dsl_free_list | Index allocator, one index per cycle | Freed index reusable next cycle |

## 1 dsl_ram_1p

### 1.1 Operation

A read is an access with `en` high and `we` low, and `rdata` carries the word in the next cycle. `rdata` then holds while `en` stays low. A write is an access with `en` and `we` high, and it writes the columns whose `col_we` bit is set. Column c is bits `[c*COL_WIDTH +: COL_WIDTH]`. After a write, `rdata` of the written columns is unknown until the next read, because the macro drives its output during a write. Contents are unknown after power-up, so no logic may read a word before writing it.

The ports are given in the following table.

| Port | Dir | Width | Meaning |
|---|---|---|---|
| clk | in | 1 | Clock |
| en | in | 1 | Access enable |
| we | in | 1 | Write when high, read when low |
| addr | in | ADDR_WIDTH | Word address, below DEPTH |
| col_we | in | WIDTH/COL_WIDTH | Column write enables, at least one set on a write |
| wdata | in | WIDTH | Write data |
| rdata | out | WIDTH | Read data, registered |

The parameters are given in the following table.

| Parameter | Default | Meaning |
|---|---|---|
| WIDTH | 256 | Word width, a multiple of COL_WIDTH |
| DEPTH | 256 | Words |
| COL_WIDTH | 256 | Write-enable granularity |
| MACRO | "fakeram7_256x256" | Macro name for the macro build |
| ADDR_WIDTH | $clog2(DEPTH) | Derived, never overridden |

### 1.2 Macro build

With `SYNTHESIS` defined the wrapper builds the array from the macro named by MACRO, which is one of `fakeram7_256x256`, `fakeram7_64x256`, `fakeram7_128x64`, `fakeram7_256x32` or `fakeram_256x64` (the name gives words by bits). Macro rows tile DEPTH and are selected by the high address bits, and macro columns tile WIDTH, with the last column padded when WIDTH is not a multiple of the macro width. An access enables only the macros of the addressed row, and a write only those of the written columns. A one-hot register of the row last read selects `rdata`, so an access to one row never disturbs the data of another. Because the macros have no write mask, COL_WIDTH must be a multiple of the macro width unless it equals WIDTH. An unknown MACRO stops elaboration.

The users and their tiling are given in the following table.

| SRAM | WIDTH × DEPTH | COL_WIDTH | Macros |
|---|---|---|---|
| Replay | 1024 × 256 | 256 | 4 × fakeram7_256x256 |
| Reorder | 2048 × 256 | 256 | 8 × fakeram7_256x256 |
| Outbound write | 2304 × 64 | 256 | 9 × fakeram7_64x256 |
| Inbound data | 2304 × 128 | 256 | 18 × fakeram7_64x256, two rows |
| Slot headers | 128 × 128 | 64 | 2 × fakeram7_128x64 |
| Firewall | 64 × 1024 | 64 | 4 × fakeram_256x64, four rows |
| Tag information | 32 × 256 | 32 | 1 × fakeram7_256x32 |

Simulation models of the macros are in `syn/models`, for netlist simulation and for the macro-build unit test, and black-box declarations for Yosys are in `syn/macros_bb.v`. A model leaves `rd_out` unknown after a write, where the PDK model returns the old word.

## 2 dsl_rf_1r1w

### 2.1 Operation

The register file has one write port and one read port, which work independently in the same cycle. A write with `we` high writes the bits of `wdata` whose `wmask` bit is set and keeps the other bits of the word. A read with `re` high returns the word in `rdata` in the next cycle, and only in that cycle, so a user that needs the word longer captures it. A read of the word written in the same cycle returns unknown data, so the user forwards the new value itself. A read of another word in that cycle returns its old contents. Contents are unknown after power-up.

The ports are given in the following table.

| Port | Dir | Width | Meaning |
|---|---|---|---|
| clk | in | 1 | Clock |
| we | in | 1 | Write enable |
| waddr | in | ADDR_WIDTH | Write address, below DEPTH |
| wmask | in | WIDTH | Bit write mask |
| wdata | in | WIDTH | Write data |
| re | in | 1 | Read enable |
| raddr | in | ADDR_WIDTH | Read address, below DEPTH |
| rdata | out | WIDTH | Read data, valid in the cycle after `re` |

The parameters are given in the following table.

| Parameter | Default | Meaning |
|---|---|---|
| WIDTH | 64 | Word width |
| DEPTH | 128 | Words |
| MACRO | "fakeregfile_128x64" | Macro name for the macro build |
| ADDR_WIDTH | $clog2(DEPTH) | Derived, never overridden |

### 2.2 Macro build

With `SYNTHESIS` defined the wrapper builds the array from the macro named by MACRO. Macro rows tile DEPTH and are selected by the high address bits, and macro columns tile WIDTH, with the last column padded when WIDTH is not a multiple of the macro width. A write enables only the macros of the addressed row, and a read only those of its row. A register of the row last read selects `rdata`. The macros take the bit mask directly, and the pad bits are never written. An unknown MACRO stops elaboration.

The macros are given in the following table.

| Macro | Words × bits |
|---|---|
| fakeregfile_128x64 | 128 × 64 |
| fakeregfile_64x64 | 64 × 64 |
| fakeregfile_32x46 | 32 × 46 |

The tilings built by the unit test are given in the following table. Users take the same rules, for example the 256-word tag records of dsl_ob_trk, each two rows of one fakeregfile_128x64 column.

| WIDTH × DEPTH | Macros |
|---|---|
| 64 × 128 | 1 × fakeregfile_128x64 |
| 32 × 256 | 8 × fakeregfile_32x46, eight rows, one padded column |
| 64 × 64 | 1 × fakeregfile_64x64 |
| 150 × 128 | 6 × fakeregfile_64x64, two rows of three columns, the last padded |

The macro models in `syn/models` return unknown data for a read of the word being written, as the behavioral model does.

## 3 dsl_fifo

The FIFO holds DEPTH entries of WIDTH bits in flops, for any DEPTH of at least 2. `push_ready`, `pop_valid` and `count` come from registers, and `pop_data` is read from storage by a registered pointer, so no path runs from the push side to the pop side within a cycle. A push while full and a pop while empty have no effect. Both sides move one entry per cycle when the FIFO is neither empty nor full. The derived parameters ADDR_WIDTH and COUNT_WIDTH ($clog2(DEPTH + 1), the width of `count`) are never overridden.

## 4 dsl_reg_slice

The slice passes `in_*` to `out_*` with one cycle of latency at full throughput. `in_ready` is `!skid_valid`, a register, so the upstream ready path is cut. When the output stalls, the entry taken in that cycle waits in a skid register and `in_ready` falls in the next cycle. `out_ready` reaches only the enable of the output register.

## 5 dsl_crc32

The CRC is zlib's `crc32` of flit bytes 0 to 123, where byte i is `in_data[8i+7:8i]`, and `out_crc` is the value that goes into bytes 124 to 127 little-endian (bits 1023 to 992 of the flit). Because the length is fixed, the CRC is a constant matrix times the data XOR a constant. Stage 1 reduces each of eight 124-bit slices to a 32-bit partial, and stage 2 XORs the partials with the constant. The masks are generated by `gen_crc_table.py` into `rtl/include/dsl_crc_table.vh`, which must not be edited by hand.

The ports are given in the following table.

| Port | Dir | Width | Meaning |
|---|---|---|---|
| clk, rst_n | in | 1 | Clock and reset |
| in_valid | in | 1 | Flit present |
| in_data | in | 992 | Flit bytes 0 to 123 |
| in_side | in | SIDE_WIDTH | Sideband, for example the whole flit |
| out_valid | out | 1 | in_valid delayed by 2 cycles |
| out_crc | out | 32 | CRC of the flit of 2 cycles before |
| out_side | out | SIDE_WIDTH | in_side delayed by 2 cycles |

The pipeline has no stall. The data and sideband registers load only with a valid flit and hold otherwise. DATA_WIDTH is fixed at 992.

## 6 dsl_rst_sync

`rst_sync_n` falls with `rst_async_n` without a clock edge and rises on the second rising edge of `clk` after `rst_async_n` rises (parameter STAGES, default 2).

## 7 dsl_rr_arb

`grant` is one-hot and combinational from `req` and a registered pointer, and it is zero only when `req` is zero. When `accept` is high the pointer moves past the granted requester, so that requester has the lowest priority in the next cycle. The requester after the one last accepted has the highest priority, and a requester that holds its request is granted within REQUESTERS accepted grants. The grant path is a prefix OR chain, so for more than about 16 requesters the caller registers the grant.

## 8 dsl_free_list

The free list hands out indices 0 to COUNT-1, for a COUNT of at least 2. `alloc_valid` is high while an index is free, and the index in `alloc_index` is taken when `alloc_ready` is high. Indices are returned with `free_valid` and `free_index`, which is always accepted. After reset the indices come from a counter in order, so no reset walk is needed. The counter is used until it has handed out all COUNT indices, and only then the ring (a dsl_fifo of COUNT entries), from which returned indices are reused oldest first. Once the ring is in use, an index freed in one cycle can be allocated in the next. Freeing an index that is not allocated is illegal.

## 9 Checkers

Each checker binds to every instance of its module. The checks are given in the following table.

| Checker | Checks |
|---|---|
| dsl_ram_1p_chk | Parameters (WIDTH a multiple of COL_WIDTH, known MACRO, whole macros per column, ADDR_WIDTH), address below DEPTH, at least one column on a write, `rdata` stable while idle, read data against a shadow of the written columns |
| dsl_rf_1r1w_chk | Parameters (known MACRO, DEPTH of at least 2, ADDR_WIDTH), write and read address below DEPTH, read data in the cycle after each read against a shadow of the written bits, with unwritten bits and a read of the word written in the same cycle left out |
| dsl_fifo_chk | Order and contents against a reference queue, `count`, `push_ready` and `pop_valid` against the queue level, pop side held while stalled |
| dsl_reg_slice_chk | Order against a reference queue, at most two entries, `in_ready` and `out_valid` against the level, output held while stalled |
| dsl_rr_arb_chk | Grant one-hot, granted only to requesters, a grant whenever there is a request, bounded wait |
| dsl_free_list_chk | No index handed out twice, no free of an index not held, `alloc_valid` whenever an index is free |

Checks of modules with a reset start one cycle after the first reset. The RAM and the register file have no reset, so their checkers take the reset of the module that instantiates them, and the driving unit must keep `en` low until its own reset has been applied. Their shadow models take every write from that reset on, because the contents are not reset. The unit tests of the two wrappers run them inside the benches `dsl_ram_1p_tb` and `dsl_rf_1r1w_tb`, which supply that reset.

## 10 Tests

`dv/unit/common/test_common.py` builds each module with Verilator (`--assert`, `--x-assign unique`, `--x-initial unique`, run with `+verilator+rand+reset+2` and a fixed seed) and runs its cocotb tests with the checkers bound. The FIFO, slice, arbiter and free list are compared cycle by cycle with Python models under random backpressure, including an asynchronous reset under traffic. The RAM is compared with a Python dictionary under random reads, column writes and idle cycles, in the behavioral build and in the macro build with the macro models. The register file is compared in the same way under random masked writes and reads in the same cycle, reads of the word being written (not compared), back-to-back reads across macro rows and single-bit writes, for the tilings of section 2.2. The CRC is compared with `zlib.crc32` on fixed patterns, random flits and every single-bit flit. Further tests drive each checker with a violation and expect the simulation to stop, elaborate the macro build of every SRAM shape and register-file tiling in Yosys and count its macros, and check that the generated table matches its generator.

Run them from the repository root with `DSL_BUILD_DIR=<build folder> python3 -m pytest dv/unit/common`.
