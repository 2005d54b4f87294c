# Holmfirth-IOCB

Holmfirth-IOCB Version 1.0 is an I/O-coherent bridge with strictly ordered writes, which joins two 64-bit AXI4 device ports to a 128-bit port on a subset of AMBA ACE for a quad-core cluster's shared L2. The release contains the RTL, the testbench with its reference model and unit benches, the formal harnesses, the Murphi protocol models, the lint, synthesis and layout flow scripts, the specification in `doc/` and the C register header.

Each write takes a 64-byte line buffer, gains Unique ownership of its line without waiting for older writes, and becomes visible only when every older write of its ordering stream has committed. Address windows, ordering modes and port enables are changed under live traffic through shadow registers and an apply sequence that stops only the affected ports.

```
            ┌──────────────┐  pieces, W words  ┌────────────────┐  ownership,   ┌───────────────┐
 dev0 AXI4 ─┤ hb_ingress   ├──────────────────►│ hb_line_buffer │  writes       │ hb_ace_master ├─ AR R RACK
 dev1 AXI4 ─┤ windows,     │◄─── placement ────┤ 32 lines, CAM, ├──────────────►│ AR AW W B,    ├─ AW W B WACK
  AW W B AR │ W buffer,    │                   │ two-slot RAM,  │◄──────────────┤ limits, RACK  │
            │ pieces, B    │                   │ eviction       │  fills, B,    │               │
            └──┬────────┬──┘                   └──┬───┬─────┬───┘  RAM reads    └───────┬───────┘
               │ AR     │ B, credit       alloc,  │   │     │ line state,               │ AR, R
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
- 32 write trackers with a 32 x 32 dependency matrix commit each stream in arrival order. Strict windows order every write of a port, relaxed windows the writes of one AXI ID.
- Each new line requests Unique ownership without waiting for older writes, with ReadUnique, or with MakeUnique when a stream head writes the whole line.
- 32 line buffers with byte masks and two data slots per line. Partial writes from both ports and from several streams merge into one line, and later writes combine into an owned line.
- Lines are written back with WriteBack, or released with Evict when clean, on idle time, a low-water mark of free lines, a waiting read or a window change.
- Writes to non-coherent windows go out as WriteNoSnoop in stream order.
- The ACE port uses only ReadOnce, ReadUnique, MakeUnique, WriteBack, Evict, ReadNoSnoop and WriteNoSnoop with the AC, CR and CD channels, with outstanding limits per class.
- Every snoop gets its CR two cycles after the AC handshake and never waits on a commit. A snooped line with uncommitted writes is requested again, and its streams wait behind it.
- Reads go out as ReadOnce or ReadNoSnoop through 16 reorder slots, in order per ID, after a hazard check against held lines.
- A write whose ownership request or WriteNoSnoop fails is dropped with everything ordered behind it, and its stream stays marked until software clears it, so a flag never lands without its data.
- Reconfiguration runs under traffic: shadow copies, per-port quiesce, drain of the affected trackers, a one-cycle epoch switch and a drain timeout. Ports the change does not touch keep running.
- APB4 registers answer from flops with one wait state. An error log keeps the first event and an exact count, and an interrupt reports errors, drops and finished applies.
- Sizes are package constants with overridable defaults (`HB_NUM_LINES`, `HB_NUM_TRK`, `HB_NUM_WINDOWS`, `HB_NUM_RD_SLOTS`, `HB_AXI_ID_W`), which the layout and the formal proofs reduce.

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
| `make soak` | runs `system_random` on seeds 1 to 200 after `make test-build` (outside CI, `SOAK_FIRST`, `SOAK_LAST` and `TEST_JOBS` change the range and the runs at once) |
| `make model` | runs the Murphi models with rumur (outside CI) |
| `make synth` | OpenROAD flow synthesis of the full-size design on IHP SG13G2 and slow-corner timing at 12.5 ns (outside CI, needs `FLOW_HOME` and `PDK_ROOT`) |
| `make pnr` | OpenROAD flow layout at the reduced sizes, then `syn/pnr_report.sh` prints routing, DRC, slack at both corners and area by unit, failing on a missing or unparsed report (outside CI, several hours, see known issue 2) |
| `make gate` | gate-level checks of the layout build: reset from X in Icarus with every control output known, and `smoke` on the netlist in Verilator (outside CI, after `make pnr` or with `GATE_NETLIST`) |

The test command is `make test`. CI runs `.ci/run`, which installs what is missing and runs lint, elab, test, formal, coverage and mutants. The whole run took 18.5 minutes on 8 cores. Rumur is installed with `apt-get install rumur` for `make model`.

The full-size bridge is synthesized and timed by `make synth` only. `make pnr` lays it out at reduced sizes (`HB_SIZE=reduced` in `syn/config.mk`: 4 line buffers, 4 write trackers, 4 address windows and 4 read reorder slots). That build keeps the full port widths, the 16 AXI IDs and all 12 SRAM macros, and comes to 63,445 cells after synthesis, above the 40,000 the flow lays out comfortably, because the ingress W buffers and decoders (about 26,000 cells) do not scale with the size defines.

## Measured results

Figures from the latest runs on this tree. Synthesis timing comes from the unplaced netlist, so it is optimistic.

| figure | target | measured | make target (test) |
|---|---|---|---|
| write throughput, full-line strictly ordered writes on both ports, 40-cycle ownership | at least 1.152 GB/s (90% of 1.28 GB/s) | 1.280 GB/s (100%) | `make test` (`throughput`) |
| ReadOnce gain on a read that hits no pending write | at most 6 cycles | 6 idle, 6 with writes on the other port, 6 for same-line reads from both ports | `make test` (`read_latency`, `read_same_line_both_ports`) |
| apply time under full write traffic, directed cases | at most 256 cycles | 64 to 157 cycles, 104 with a 64-beat burst accepted just before | `make test` (`apply_time`, `coherent_to_noncoherent_swap`) |
| apply time under the target's conditions, random traffic mixes | at most 256 cycles, plus the beats beyond 16 of a longer burst in flight | missed: longest apply per seed 293 to 453 cycles, all 8 seeds over their bound (known issue 1) | `make test` (`apply_bound_random`, seeds 1 to 8) |
| apply time with backpressure (outside the target's conditions) | none | longest 248 to 349 cycles (`reconfig_random`), up to 1,064 cycles (`system_random`) | `make test` |
| snoop CR after the AC handshake | at most 4 cycles | 2 cycles | `make test` (coherence tests), `make formal` (`cr_bound`) |
| regression | every run passes | 174 of 182 runs pass. The 8 `apply_bound_random` runs fail (known issue 1) | `make test` |
| system test soak | every seed passes | 200 of 200 seeds pass. Longest apply per seed 269 to 1,864 cycles (backpressure, outside the target's conditions) | `make soak` (`system_random`, seeds 1 to 200) |
| formal proofs | every property proved | 36 of 36 in 203 s: tracker ordering, exactly once, drop, placement and progress (8, unbounded at 4 entries and depth 10 at full size), CR bound (2, unbounded at 4 lines), apply bound (2, unbounded by k-induction at 2 windows), epoch switch only with the changing windows' lines closed and the affected ports idle (2, unbounded at 2 windows), unknown class-0 R and B IDs at reduced sizes (4, unbounded at 4 lines), exclusive ownership and WriteBack only from Unique (4, depth 16 at 2 lines and 4 entries), one B per AW in order, W beats consumed once and the decode table per burst (6, depth 16 at 4 entries and 2 lines) | `make formal` |
| line and branch coverage of `rtl/` | at least 90% | 99.4% of lines, 98.2% of branches, 18 lines and 14 branches excluded with reasons, 1 cover point not reached (known issue 6) | `make coverage` |
| planted test bugs | every row killed, at most two waived | 34 rows: 32 killed, 2 waived as equivalent with their reasons (m16, m33) | `make mutants` |
| protocol models | no error within five minutes | message model at two streams and four lines: 631,942 states, no error, 28 s. Pipeline model with the registered snoop lookup: 201,495 states, no error, 159 s. Both on 8 cores with the machine otherwise idle; under a full load the pipeline model ran past its 300 s limit | `make model` |
| setup slack at 12.5 ns, slow corner, unplaced | at least 0 ns | +0.598 ns, TNS 0. Worst path from a tracker entry to the line buffer's ownership queue | `make synth` |
| cells and area, full size | none set | 289,547 cells, 5.43 mm2 (line buffer 152,519 cells, ingress 41,867, registers 34,235, tracker 30,729, read path 17,478, ACE engine 9,384, snoop 3,312, RAM macros 1.16 mm2) | `make synth` |
| layout at reduced sizes | every net routed, no DRC violation, no negative slack at either corner | missed, no routed result (known issue 2). Best figures on the tree before the ACE W and APB fixes: placement and clock tree with setup +0.148 ns and hold +0.200 ns on placement parasitics; global routing with no overflow (26.5% usage); on route parasitics setup -0.117 ns after repair and hold -0.609 ns when hold repair was stopped | `make pnr` |
| gate-level, synthesized netlist of the layout build | every control output known after reset from X, one top-level test passes | reset from X in Icarus: pass, every control output known within 72 cycles. `smoke` on the netlist in Verilator: pass. 63,445 cells | `make gate` (with `GATE_NETLIST` set to the synthesis result of the layout build) |

## Known issues

Every item below is a gap that the tests, the checks or a review found and that is not closed yet. None of them is a known data corruption or hang. Items 1 and 2 are missed targets.

| # | issue | reason and state |
|---|---|---|
| 1 | Applies exceed the 256-cycle target under the target's conditions: all 8 `apply_bound_random` seeds fail (listed in `dv/tests/cases/known_failures.list`), the longest apply of a seed is 293 to 453 cycles. | Every first failing apply has ordered non-coherent writes in flight. A strict or same-ID WriteNoSnoop chain goes out one round trip at a time (4 W beats, a 40-cycle B, 6 cycles to the next AW), the burst held in decode adds to the 4 pieces in flight, and a long non-coherent burst costs about 51 cycles per line against the stated allowance of one cycle per beat beyond 16. Shortening it changes a stated rule (count the held burst in the limit of 4, let ordered WriteNoSnoops overlap on one ACE ID, or restate the long-burst allowance for non-coherent windows). Coherent traffic alone can also run long: a full line is written back as soon as its first full-line write commits even while a younger write to the same bytes waits to be placed, so the line is taken again (seen at 264 cycles before the APB wait state moved the traffic). |
| 2 | The layout (`make pnr`) has not reached a routed result. Best figures, at the reduced sizes on the tree before the ACE W and APB fixes: placement and clock tree in 47 minutes with setup +0.148 ns and hold +0.200 ns on placement parasitics. With global-route parasitics the clock latency ranges from 2.2 to 3.8 ns (1.54 ns skew), setup repair ended at -0.117 ns (`apb_paddr` to `apb_prdata`) and hold repair was at -0.609 ns after 40 iterations when it was stopped. A second run from the same clock-tree database, with the flow's post-route repair skipped (`SKIP_INCREMENTAL_REPAIR=1`, not a `make pnr` setting), had detailed routing at 20% of its first pass with no violation after 18 minutes when it was stopped. | Global routing has no overflow (26.5% usage), but the clock tree, built on placement parasitics across a 1.9 mm die with two macro columns, shows over 1.5 ns of skew once routed, so hold repair on route parasitics meets thousands of endpoints and runs for hours. The APB input-to-output paths are removed in the RTL since (responses from flops). The clock tree (buffer distance, die size, macro placement) needs work before a clean layout. |
| 3 | The gate-level checks have run on the synthesized netlist of the layout build only, not on a routed netlist. | The layout has no routed result yet (item 2). |
| 4 | The layout build is 63,445 cells, above the 40,000 the flow lays out comfortably. | The ingress W buffers and decoders (about 26,000 cells) do not scale with the size defines. |
| 5 | The line buffer is the largest unit (see `make synth` in the results). | Most of it is the per-line state and the 32-line broadcast of retire, word and snoop events. |
| 6 | One test-plan cover point, `evict_alloc_c`, is not reached (`make coverage`). | It is argued unreachable by legal stimulus: an apply changes a window's enable, range or coherent bit only once no line of that window is held and the affected ports are idle, which `hb_apply_close` proves for the apply sequencer. The other steps of the argument are not proved. Listed in `dv/tests/cases/known_failures.list`. |
| 7 | `system_random` and `reconfig_random` see applies of up to about 1,000 and 349 cycles. | Both run with backpressure on the ACE channels, outside the conditions of the 256-cycle target, and report their longest apply. |
| 8 | The error log record is checked against a window, not a cycle. | A device request error may reach the log anywhere from its AW or AR handshake to its B or first R beat, as the specification now states, and a dropped write accepted before its stream's mark was sure to be set may log code 13 for none to all of its pieces, so `system_random` checks `ERR_COUNT` against a range there. |
| 9 | The bounded proofs stop at depth 16 (`hb_lb_snoop`, `hb_ingress_trk`) and 10 (`hb_tracker` at full size). | Each extra step roughly doubles the run time. The line buffer proof reaches its first snoop take at step 10 and first WriteBack at step 13, but a second ownership fill after a snoop is not shown to be reached within depth 16. |
| 10 | The pipeline model is close to its five-minute budget. | It took 159 s on an idle 8-core machine, but most of the time is the liveness check after the search, which runs on one thread, and on a fully loaded machine it ran past the 300 s limit of `make model`. Any growth of the model needs a cut first. |
| 11 | The planted-bug table has 34 rows: 31 of the first 34 and 3 drawn later. | Three rows left the table because the registered snoop lookup removed their lines, and three snoop rows were drawn to replace them. Two rows are waived as equivalent with their reasons (m16, m33). |
