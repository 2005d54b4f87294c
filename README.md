# Holmfirth-IOCB

Holmfirth-IOCB is an I/O-coherent bridge with strictly ordered writes, which joins two 64-bit AXI4 device ports to a 128-bit port on a subset of AMBA ACE for a quad-core cluster's shared L2. This tree is release 1.0 with the changes listed under "Changes since 1.0", on the way to release 1.1, which is not signed off yet. It contains the RTL, the testbench with its reference model and unit benches, the formal harnesses, the Murphi protocol models, the lint, synthesis and layout flow scripts, the specification in `doc/` and the C register header.

Each write takes a 64-byte line buffer, gains Unique ownership of its line without waiting for older writes, and becomes visible only when every older write of its ordering stream has committed. Address windows, ordering modes and port enables are changed under live traffic through shadow registers and an apply sequence that stops only the affected ports.

```
            ┌──────────────┐  pieces, W words  ┌────────────────┐  ownership,   ┌───────────────┐
 dev0 AXI4 ─┤ hb_ingress   ├──────────────────►│ hb_line_buffer │  writes       │ hb_ace_master ├─ AR R RACK
 dev1 AXI4 ─┤ windows,     │◄─── placement ────┤ 32 lines, CAM, ├──────────────►│ AR AW W B,    ├─ AW W B WACK
  AW W B AR │ W buffer,    │                   │ two-slot RAM,  │◄──────────────┤ limits, RACK  │
            │ pieces, B    │                   │ eviction       │  fills, B,    │               │
            └──┬────────┬──┘                   └──┬───┬─────┬───┘  RAM reads    └───────┬───────┘
               │ AR     │ retires         alloc,  │   │     │ line state,               │ AR, R
               │     ┌──┴─────────┐       retire, │   │     │ take, CD reads            │
               │     │ hb_tracker ├───────────────┘   │  ┌──┴───────┐                   │
               │     │ 32 entries │  line status      │  │ hb_snoop ├─ AC CR CD         │
               │     └────────────┘                   │  └──────────┘                   │
            ┌──┴───────────┐  held lines, close       │                                 │
 dev R ◄────┤ hb_read_path ├──────────────────────────┘                                 │
            │ hazard, ROB  ├────────────────────────────────────────────────────────────┘
            └──────────────┘

            ┌──────────────┐
 APB ───────┤ hb_regs      ├─ configuration to the units, status and errors back
 irq ◄──────┤ shadow copy, │
            │ apply, log   │
            └──────────────┘
```

## Features

- Two AXI4 slave ports with 16 IDs each take INCR and WRAP bursts of any legal length and size, narrow and unaligned.
- W data may arrive ahead of their address and wait in a 16-beat buffer per port. The beat count comes from AWLEN only, never from WLAST.
- Each burst is decoded against a 16-entry window table (4 KB pages, enable, coherent, strict, port mask).
- 32 write trackers with a 32 x 32 dependency matrix commit each stream in burst arrival order. Strict windows order every burst of a port, relaxed windows the bursts of one AXI ID. The pieces of one burst become visible in any order.
- Each port reserves one of its 40 B entries at every AW handshake. A burst's B waits for every one of its pieces, Bs leave in AW order per port, and no commit waits on a device port, so a device holding BREADY low stops only its own port's AW once its entries are used.
- Each new line requests Unique ownership without waiting for older writes, with ReadUnique, or with MakeUnique when a stream head writes the whole line.
- 32 line buffers with byte masks and two data slots per line. Partial writes from both ports and from several streams merge into one line, and later writes combine into an owned line.
- Lines are written back with WriteBack, or released with Evict when clean, on idle time, a low-water mark of free lines, a waiting read or a window change. A fully written line is kept while a waiting coherent write targets it, unless it has one of those close reasons.
- Writes to non-coherent windows go out as WriteNoSnoop. The pieces of one burst issue together, bursts of one stream one after another, and at most 2 non-coherent bursts of a port are in flight. During an apply's drain WriteNoSnoop goes ahead of WriteBack and Evict.
- The ACE port uses only ReadOnce, ReadUnique, MakeUnique, WriteBack, Evict, ReadNoSnoop and WriteNoSnoop with the AC, CR and CD channels, with outstanding limits per class.
- Every snoop gets its CR two cycles after the AC handshake and never waits on a commit. A snooped line with uncommitted writes is requested again, and its streams wait behind it.
- Reads go out as ReadOnce or ReadNoSnoop through 16 reorder slots, in order per ID, after a hazard check against held lines.
- A write whose ownership request or WriteNoSnoop fails is dropped with everything ordered behind it, and its stream stays marked until software clears it, so a flag never lands without its data.
- Reconfiguration runs under traffic: shadow copies, per-port quiesce, drain of the affected trackers, a one-cycle epoch switch and a drain timeout. Ports the change does not touch keep running.
- APB4 registers answer from flops with one wait state. An error log keeps the first event and an exact count, and an interrupt reports errors, drops and finished applies.
- Sizes are package constants with overridable defaults (`HB_NUM_LINES`, `HB_NUM_TRK`, `HB_NUM_WINDOWS`, `HB_NUM_RD_SLOTS`, `HB_AXI_ID_W`, `HB_WBUF_DEPTH`), which the layout and the formal proofs reduce.

## Changes since 1.0

- The burst is the ordering unit. The pieces of one non-coherent burst issue their WriteNoSnoops together instead of one round trip at a time, and every piece still waits for every piece of the older bursts of its stream.
- B entries are reserved at AW acceptance (error and disabled-port bursts included), each entry counts its burst's live pieces and ORs their errors, and the B credit is gone from the commit condition. RACK now has a bound (`RACK_BOUND`, 48 cycles) that no device port can stretch.
- Non-coherent admission counts bursts (2 per port, the one in decode included) instead of pieces.
- WriteNoSnoop goes ahead of WriteBack and Evict while an apply drains, and a full line with a waiting coherent write is not written back unless it is closed.
- The layout SDC times the ports against a virtual clock whose early and late source latency are the bridge's own clock insertion delays, and the reduced layout build also reduces the AXI ID width and the W buffer depth.
- The FIFO has no flush input any more, since every instance tied it low.
- The line buffer's write request valid is named `lb_ace_wr_valid_s0`, because it is an AND of two flops rather than a flop.
- New tests for per-burst order, reverse piece B order, WriteNoSnoop errors within a burst, B entries and a flag behind an error B, BREADY held low for 5,000 cycles (with and without a reset), the apply chains of the budget and long non-coherent bursts at an apply. `make soak` also runs `apply_bound_random` on seeds 1 to 100.

## Layout

| folder | contents |
|---|---|
| `rtl/` | SystemVerilog sources, `hb_iocb.f` lists the whole design |
| `dv/` | top-level testbench, tracker and line buffer unit benches, bound checkers, formal harnesses, gate-level driver, test lists, planted-bug table, coverage exclusions |
| `doc/` | specification (reStructuredText), starting with `interface.rst` |
| `model/` | Murphi models of the ownership and commit protocol |
| `syn/` | elaboration check, synthesis, timing and layout scripts, one flow config and SDC |
| `sw/` | C register header `hb_iocb_regs.h` |
| `scripts/` | test, coverage, formal and planted-bug runners |
| `.ci/` | CI entry point `run` |

## Use

| command | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang `-Wextra` on the design, at full and at the reduced layout sizes |
| `make elab` | Yosys reads the design and fails on a latch, loop, undriven or multiply driven net |
| `make test` | builds the top-level and unit testbenches and runs `dv/tests/cases/regression.list` |
| `make formal` | SymbiYosys proofs of ordering, exclusive ownership, exactly-once delivery and response bounds, at reduced sizes set by the size defines |
| `make coverage` | line, branch and cover-point coverage of the regression (after `make test`), target 90% |
| `make mutants` | applies each planted test bug to a copy and runs its tests (after `make test`) |
| `make soak` | runs `system_random` on seeds 1 to 200 and `apply_bound_random` on seeds 1 to 100 after `make test-build` (outside CI, `SOAK_FIRST`, `SOAK_LAST`, `SOAK_APPLY_FIRST`, `SOAK_APPLY_LAST` and `TEST_JOBS` change the range and the runs at once) |
| `make model` | runs the Murphi models with rumur (outside CI) |
| `make synth` | OpenROAD flow synthesis of the full-size design on IHP SG13G2 and slow-corner timing at 12.5 ns (outside CI, needs `FLOW_HOME` and `PDK_ROOT`) |
| `make pnr` | OpenROAD flow layout at the reduced sizes, then `syn/pnr_report.sh` prints routing, DRC, slack at both corners and area by unit, failing on a missing or unparsed report (outside CI, several hours, see known issue 2) |
| `make gate` | gate-level checks of the layout build: reset from X in Icarus with every control output known, and `smoke` on the netlist in Verilator (outside CI, after `make pnr` or with `GATE_NETLIST`) |

The test command is `make test`. CI runs `.ci/run`, which installs what is missing and runs lint, elab, test, formal, coverage and mutants. The whole run took 72 minutes on 8 cores shared with a soak, a synthesis and a layout (test 923 s, formal 530 s, mutants 2,801 s). Rumur is installed with `apt-get install rumur` for `make model`.

The full-size bridge is synthesized and timed by `make synth` only. `make pnr` lays it out at reduced sizes (`HB_SIZE=reduced` in `syn/config.mk`: 4 line buffers, 4 write trackers, 4 address windows and 4 read reorder slots). That build also sets 2-bit AXI IDs (`HB_AXI_ID_W=2`) and an 8-beat W buffer (`HB_WBUF_DEPTH=8`), keeps every other port width and all 12 SRAM macros, and comes to 60,417 cells after synthesis (tree before the B entry change), above the 40,000 the flow lays out comfortably (known issue 4).

## Measured results

Figures from the runs on this tree (`.ci/run` on a clean clone with an empty HOME, and the other targets in separate worktrees of the same RTL) unless a row says otherwise. Synthesis timing comes from the unplaced netlist, so it is optimistic.

| figure | target | measured | make target (test) |
|---|---|---|---|
| write throughput, full-line strictly ordered writes on both ports, 40-cycle ownership | at least 1.152 GB/s (90% of 1.28 GB/s) | 1.280 GB/s (100%) | `make test` (`throughput`) |
| ReadOnce gain on a read that hits no pending write | at most 6 cycles | 6 idle, 6 with writes on the other port, 6 for same-line reads from both ports | `make test` (`read_latency`, `read_same_line_both_ports`) |
| apply time under full write traffic, directed cases | at most 256 cycles, plus the allowance for a longer burst | 64 to 233 cycles. 190 and 167 for the budget's non-coherent chain in a window flipping with 26 held lines, 128 and 233 for a full line with a waiting write (with a read waiting too), 104 with a 64-beat coherent burst accepted just before, 137 and 314 with 64-beat and 256-beat non-coherent bursts (bounds 324 and 612) | `make test` (`apply_time`, `coherent_to_noncoherent_swap`, `apply_nc_chain_flip`, `full_line_waiting_write_apply`, `full_line_waiting_write_read`, `nc_long_burst_apply`) |
| apply time under the target's conditions, random traffic mixes | at most 256 cycles, plus the allowance for a longer burst | seeds 1 to 8: longest apply per seed 121 to 249 cycles, all within their bound. Seeds 1 to 100: 98 within their bound, seeds 70 and 83 at 265 cycles against 256 (known issue 1) | `make test` (`apply_bound_random`, seeds 1 to 8), `make soak` (seeds 1 to 100) |
| apply time with backpressure (outside the target's conditions) | none | longest 105 to 167 cycles (`reconfig_random`), up to 1,070 cycles (`system_random` in `make test`), 1,237 (`hunt_combined`), 185 to 2,041 cycles per seed in `make soak` | `make test`, `make soak` |
| snoop CR after the AC handshake | at most 4 cycles | 2 cycles | `make test` (coherence tests), `make formal` (`cr_bound`) |
| regression | every run passes | 220 of 220 runs pass, no known failure listed | `make test` |
| system test soak | every seed passes | `system_random` seeds 1 to 200: 199 pass. Seed 165 failed a reference model check that matched a WriteNoSnoop to a piece whose beats had not all arrived. The model was fixed, and seed 165 then passed with seeds 1 to 11 and 164 to 166; the 200 seeds were not run again. `apply_bound_random` seeds 1 to 100: 98 pass (known issue 1) | `make soak` |
| formal proofs | every property proved | 69 of 69 in 529 s: tracker ordering over bursts, exactly once, drop, placement, progress and the retire report (9, each unbounded at 4 entries and to depth 10 at full size, 18 results), CR bound (2, unbounded at 4 lines), apply bound (2, unbounded by k-induction at 2 windows), epoch switch only with the changing windows' lines closed and the affected ports idle (2, unbounded at 2 windows), unknown class-0 R and B IDs at reduced sizes (4, unbounded at 4 lines), exclusive ownership, WriteBack only from owned lines, no WriteBack of a taken line and the CR bound per line with 9 strengthening invariants (13, each unbounded by k-induction at 2 and at 4 lines, 26 results), a second fill after a snoop and its WriteBack (2 covers, reached), one B per AW in AW order per port, no B while a piece of its burst is live, B entries per burst, W beats consumed once and the decode table per burst (8, depth 16 at 4 entries and 2 lines) and 5 covers that reach those checks | `make formal` |
| line and branch coverage of `rtl/` | at least 90% | 99.5% of lines, 97.9% of branches, exclusions with reasons, 1 cover point not reached (known issue 5) | `make coverage` |
| planted test bugs | every row killed, at most two waived | 34 rows. The last full run, before the FIFO flush input was removed, killed 32 and left 2 waived as equivalent with their reasons (m16, m33). The two rows drawn to replace m04 and m22 were run alone on this tree and killed, m38 by `err_count_exact_a` in `random_mix` and m39 by `err_record_with_count_a` in `unknown_id_responses`. The other rows were not run again | `make mutants` |
| protocol models | no error within five minutes | message model at two streams and four lines, a stream's second piece may join the first piece's burst: 911,598 states, no error, 112 s. Pipeline model with a two-piece burst and per-burst B entries: 97,887 states, no error, 84 s. Whole target 234 s, on a machine shared with the regression and a layout | `make model` |
| setup slack at 12.5 ns, slow corner, unplaced | at least 0 ns | +0.942 ns, TNS 0. Worst path from a line state flop to the line buffer's ownership request ring | `make synth` |
| cells and area, full size | none set | 304,319 cells, 5.79 mm2 (line buffer 152,806 cells, ingress 47,475, registers 34,105, tracker 31,721, read path 25,608, ACE engine 9,300, snoop 3,281, RAM macros 1.16 mm2) | `make synth` |
| layout at reduced sizes | every net routed, no DRC violation, no negative slack at either corner | missed, no routed result (known issue 2). Best figures of this attempt, with the ports timed against the insertion delay: clock tree insertion 1.567 to 2.086 ns (slow) and 0.903 to 1.380 ns (fast), setup +0.19 ns and hold +0.20 ns after the clock tree on placement parasitics, global routing with no overflow (30.4% usage), then after antenna repair on global-route parasitics setup -0.67 ns and hold -0.49 ns at the slow corner. Detailed routing reached 10% of its first pass with no violation | `make pnr` |
| gate-level, synthesized netlist of the layout build | every control output known after reset from X, one top-level test passes | not run on this tree (known issue 3). On release 1.0's layout build: reset from X in Icarus with every control output known within 72 cycles, `smoke` on the netlist in Verilator | `make gate` (with `GATE_NETLIST` set to the synthesis result of `make pnr`) |

## Known issues

Every item below is a gap that the tests, the checks or a review found and that is not closed yet. None of them is a known data corruption or hang. Items 1 and 2 are missed targets.

| # | issue | reason and state |
|---|---|---|
| 1 | Two `make soak` seeds of `apply_bound_random` (70 and 83) each have one apply of 265 cycles against 256. | In both, a coherent window flips to non-coherent with no WriteNoSnoop in flight. The drain's window close sends a newly owned line to closing while a younger coherent write that overlaps it waits to be placed, so the line is written back and requested again (about 100 to 116 cycles from its first fill to its second). The head of port 0 was also held 35 to 49 cycles behind a full line written back under a waiting write that began to wait in the cycle of the line's last commit. Keeping a window-closed line for a waiting coherent write brought both to 215 and 163 cycles in an experiment not kept here, but it changes the rule that a drain close is never held back. |
| 2 | The layout (`make pnr`) has no routed result. This attempt, with the ports timed against the insertion delay: clock tree spread 0.52 ns (slow) and 0.48 ns (fast) on placement parasitics, setup +0.19 ns and hold +0.20 ns after repair, global routing with no overflow. After antenna repair on global-route parasitics, setup is -0.67 ns (slow corner, `ing_lb_word_q` to `line_all_strb_q`) and hold -0.49 ns (slow corner, an R data input of the read path's slot RAM macro, whose hold time is 0.86 ns). | Detailed routing ran at about 10% of its first pass in 15 minutes on a loaded machine and was stopped before it finished, so there is no DRC count and no routed slack. The run was made on the tree before the B entry change. OpenSTA keeps one early and one late source latency for a clock, so the SDC takes the fast corner's smallest and the slow corner's largest insertion delay for both corners. |
| 3 | The gate-level checks have not run on this tree. | There is no routed netlist (item 2), and the synthesized netlist of the layout build was not simulated this time. |
| 4 | The layout build is 60,417 cells, above the 40,000 the flow lays out comfortably. | The ingress is 22,142 cells at the reduced sizes, mostly four window decoders (about 1,979 cells each) and two W buffers (about 1,670 cells each) that the size defines do not shrink further. |
| 5 | One test-plan cover point, `evict_alloc_c`, is not reached (`make coverage`). | It is argued unreachable by legal stimulus: an apply changes a window's enable, range or coherent bit only once no line of that window is held and the affected ports are idle, which `hb_apply_close` proves for the apply sequencer. The other steps of the argument are not proved. Listed in `dv/tests/cases/known_failures.list`. |
| 6 | The line buffer is the largest unit (see `make synth` in the results). | Most of it is the per-line state and the 32-line broadcast of retire, word and snoop events. |
| 7 | `system_random` and `reconfig_random` see applies of up to 2,041 and 167 cycles. | Both run with backpressure on the ACE channels, outside the conditions of the 256-cycle target, and report their longest apply. |
| 8 | The error log record is checked against a window, not a cycle. | A device request error may reach the log anywhere from its AW or AR handshake to its B or first R beat, as the specification states, and a dropped write accepted before its stream's mark was sure to be set may log code 13 for none to all of its pieces, so `system_random` checks `ERR_COUNT` against a range there. |
| 9 | Two proofs are bounded: `hb_ingress_trk` at depth 16 and `hb_tracker` at full size at depth 10. | The ingress properties count bursts and beats across several queues, and an inductive proof needs per-ID counts over every queue that are not written yet (abc pdr proved none of the six in 17 minutes). A cover run shows each of its checks is reached within depth 16. The tracker is proved unbounded at 4 entries. |
| 10 | The planted-bug table has 34 rows: 29 of the first 34 and 5 drawn later. | Three snoop rows left the table because the registered snoop lookup removed their lines, and two rows (m04, m22) left with the FIFO flush input. Five rows were drawn to replace them in the same units (m35 to m39). Two rows are waived as equivalent with their reasons (m16, m33). |
| 11 | When two read pieces of the same address and shape are in flight at once, the read scoreboard checks a device beat's RRESP against the ACE read of either piece. | The two reads cannot be told apart at the ACE port. Data are still checked against the reference model, and every other beat against its own ACE read. |
| 12 | The Bs of a port leave in AW order whatever their IDs. | A relaxed burst's B waits behind an older burst of another ID, and a slow older burst can use all 40 B entries of the port and stop its AW with BREADY high. The specification states the order. |
| 13 | While a port has 2 non-coherent bursts in flight it takes no AW, coherent ones included. | The window of a burst is known only after decode, so the limit is applied at AW acceptance. Coherent traffic mixed with non-coherent traffic on one port loses some AW throughput. |
| 14 | During a drain a WriteNoSnoop can still wait for one WriteBack already in the line buffer's request register and for up to four WriteBack W jobs (16 beats) in the engine. | The priority acts on the request rings only. It is counted as an effect outside the apply budget's chains, and the measured applies include it. |
| 15 | The 6 cycles from a WriteNoSnoop's B to the next WriteNoSnoop of its stream were not shortened. | The B, the engine's response register, the commit flag, the row clear, the write ring, the request register and the AW register each take a cycle. Removing the row-clear cycle would put the retire arbiter on the line-ready path. |
| 16 | The testbench's RACK monitor checks `RACK_BOUND` only for responses with no AC handshake before their RACK. | The interface gives the bound for that case only. `hb_rack_bound_checker` asserts the RTL's own bound, NUM_TRK + 4 cycles plus one per AC handshake, in every test. |
| 17 | The pipeline model leaves out WriteNoSnoop, the admission limit and a drop that spares the other pieces of its burst, and the message model checks that drop rule for ownership errors only. | Free piece spans and longer bursts took the pipeline model past its state budget. See the protocol models document. |
| 18 | `bready_low_reset` stops the CPU agents before its reset. | The interconnect model drops snoops pending at reset, so a CPU access waiting on one would never end. |
| 19 | The burst order checker takes the decode-full flag and the admission count from RTL registers for its AWREADY assertion. | The other terms of that assertion are modelled from the ports. |
| 20 | Release 1.1 is not signed off. | Its review item on explicit enables for the registers that load every cycle is not done, and `make pnr` and `make gate` have not passed on this tree. |
