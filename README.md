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

The test command is `make test`. CI runs `.ci/run`, which installs what is missing and runs lint, elab, test, formal, coverage and mutants. The whole run took 53 minutes on 8 cores that two layout runs shared (18.5 minutes on an idle machine for the previous tree). Rumur is installed with `apt-get install rumur` for `make model`.

The full-size bridge is synthesized and timed by `make synth` only. `make pnr` lays it out at reduced sizes (`HB_SIZE=reduced` in `syn/config.mk`: 4 line buffers, 4 write trackers, 4 address windows and 4 read reorder slots). That build keeps the full port widths, the 16 AXI IDs and all 12 SRAM macros, and comes to 66,374 cells after synthesis, above the 40,000 the flow lays out comfortably, because the ingress W buffers and decoders (about 26,000 cells) do not scale with the size defines.

## Measured results

Figures from the runs on this release, on clean clones of the release tree unless a row says otherwise. Synthesis timing comes from the unplaced netlist, so it is optimistic.

| figure | target | measured | make target (test) |
|---|---|---|---|
| write throughput, full-line strictly ordered writes on both ports, 40-cycle ownership | at least 1.152 GB/s (90% of 1.28 GB/s) | 1.280 GB/s (100%) | `make test` (`throughput`) |
| ReadOnce gain on a read that hits no pending write | at most 6 cycles | 6 idle, 6 with writes on the other port, 6 for same-line reads from both ports | `make test` (`read_latency`, `read_same_line_both_ports`) |
| apply time under full write traffic, directed cases | at most 256 cycles | 64 to 157 cycles, 104 with a 64-beat burst accepted just before | `make test` (`apply_time`, `coherent_to_noncoherent_swap`) |
| apply time under the target's conditions, random traffic mixes | at most 256 cycles, plus the beats beyond 16 of a longer burst in flight | missed: longest apply per seed 293 to 453 cycles, all 8 seeds over their bound (known issue 1) | `make test` (`apply_bound_random`, seeds 1 to 8) |
| apply time with backpressure (outside the target's conditions) | none | longest 248 to 349 cycles (`reconfig_random`), up to 1,510 cycles (`system_random` in `make test`), up to 2,350 cycles in `make soak` | `make test`, `make soak` |
| snoop CR after the AC handshake | at most 4 cycles | 2 cycles | `make test` (coherence tests), `make formal` (`cr_bound`) |
| regression | every run passes | 195 of 203 runs pass. The 8 `apply_bound_random` runs fail (known issue 1). Longest `system_random` apply 1,510 cycles (backpressure) | `make test` |
| system test soak | every seed passes | 200 of 200 seeds pass. Longest apply per seed 267 to 2,350 cycles (backpressure, outside the target's conditions). Seeds 201 to 600 also passed on the tree before the two read-path fixes | `make soak` (`system_random`, seeds 1 to 200) |
| formal proofs | every property proved | 64 of 64 in 345 s: tracker ordering, exactly once, drop, placement and progress (8, each unbounded at 4 entries and to depth 10 at full size, 16 results), CR bound (2, unbounded at 4 lines), apply bound (2, unbounded by k-induction at 2 windows), epoch switch only with the changing windows' lines closed and the affected ports idle (2, unbounded at 2 windows), unknown class-0 R and B IDs at reduced sizes (4, unbounded at 4 lines), exclusive ownership, WriteBack only from owned lines, no WriteBack of a taken line and the CR bound per line with 9 strengthening invariants (13, each unbounded by k-induction at 2 and at 4 lines, 26 results), a second fill after a snoop and its WriteBack (2 covers, reached at steps 19 and 23), one B per AW in order, W beats consumed once and the decode table per burst (6, depth 16 at 4 entries and 2 lines) and 4 covers that reach those checks | `make formal` |
| line and branch coverage of `rtl/` | at least 90% | 99.4% of lines, 98.3% of branches, 18 lines and 14 branches excluded with reasons, 1 cover point not reached (known issue 6) | `make coverage` |
| planted test bugs | every row killed, at most two waived | 34 rows: 32 killed, 2 waived as equivalent with their reasons (m16, m33) | `make mutants` |
| protocol models | no error within five minutes | message model at two streams and four lines: 631,942 states, no error, 86 s. Pipeline model: 87,440 states, no error, 43 s. Whole target 2 min 51 s, on 8 cores shared with a layout and a CI run | `make model` |
| setup slack at 12.5 ns, slow corner, unplaced | at least 0 ns | +0.675 ns, TNS 0. Worst path from a tracker entry to the line buffer's ownership queue | `make synth` |
| cells and area, full size | none set | 302,931 cells, 5.65 mm2 (line buffer 154,244 cells, ingress 41,749, registers 34,942, tracker 30,930, read path 28,387, ACE engine 9,344, snoop 3,312, RAM macros 1.16 mm2) | `make synth` |
| layout at reduced sizes | every net routed, no DRC violation, no negative slack at either corner | missed, no routed result (known issue 2). Best figures, attempt 3 on this release's RTL: setup +0.051 ns and hold +0.200 ns after the clock tree on placement parasitics, global routing with no overflow (24% usage), and on route parasitics after repair setup -0.61 ns and hold -0.05 ns at the slow corner, with 0.90 ns clock skew | `make pnr` |
| gate-level, synthesized netlist of the layout build | every control output known after reset from X, one top-level test passes | reset from X in Icarus: pass, every control output known within 72 cycles. `smoke` on the netlist in Verilator: pass. 66,374 cells | `make gate` (with `GATE_NETLIST` set to the synthesis result of `make pnr`) |

## Known issues

Every item below is a gap that the tests, the checks or a review found and that is not closed yet. None of them is a known data corruption or hang. Items 1 and 2 are missed targets.

| # | issue | reason and state |
|---|---|---|
| 1 | Applies exceed the 256-cycle target under the target's conditions: all 8 `apply_bound_random` seeds fail (listed in `dv/tests/cases/known_failures.list`), the longest apply of a seed is 293 to 453 cycles. | Every first failing apply has ordered non-coherent writes in flight. A strict or same-ID WriteNoSnoop chain goes out one round trip at a time (4 W beats, a 40-cycle B, 6 cycles to the next AW), the burst held in decode adds to the 4 pieces in flight, and a long non-coherent burst costs about 51 cycles per line against the stated allowance of one cycle per beat beyond 16. Shortening it changes a stated rule (count the held burst in the limit of 4, let ordered WriteNoSnoops overlap on one ACE ID, or restate the long-burst allowance for non-coherent windows). Coherent traffic alone can also run long: a full line is written back as soon as its first full-line write commits even while a younger write to the same bytes waits to be placed, so the line is taken again. |
| 2 | The layout (`make pnr`) has no routed result after three attempts. Attempt 3, on this release's RTL with TopMetal1 open for routing: placement and clock tree with setup +0.051 ns and hold +0.200 ns on placement parasitics (3,813 hold buffers), global routing with no overflow (24% usage). On route parasitics after repair, setup is -0.61 ns (slow corner, `apb_paddr` to a shadow window register through hold delay cells) and hold -0.05 ns (slow corner, a data input of the read path's slot RAM), with a worst clock skew of 0.90 ns (latencies 1.88 and 2.78 ns, 1.54 ns skew in attempt 2). Detailed routing was running at the stop, so there is no DRC count. The same settings on the tree before the two read-path fixes gave setup -0.17 ns and hold -0.09 ns with 1.05 ns skew. | Every data input has a minimum input delay of zero against the ideal clock at the port, while the flops and macros that capture it sit about 2 to 3 ns down the clock tree, so hold repair puts 2 to 3 ns of delay cells on each input path (over 4,000 endpoints at the clock tree stage). At the slow corner the same cells push those paths past the 30% maximum input delay. The SDC models the peers as flops with no clock insertion delay, and changing that (a virtual clock for the ports with the tree's insertion delay as source latency, or a smaller hold budget on the ports) is a constraint change that waits for a decision. The SRAM macros' hold time of about 0.9 ns at their data inputs gives the remaining hold misses. The APB input-to-output paths of attempt 2 are gone (responses from flops). |
| 3 | The gate-level checks have run on the synthesized netlist of the layout build only, not on a routed netlist. | The layout has no routed result (item 2). |
| 4 | The layout build is 66,374 cells, above the 40,000 the flow lays out comfortably. | The ingress W buffers and decoders (about 26,000 cells) do not scale with the size defines. |
| 5 | The line buffer is the largest unit (see `make synth` in the results). | Most of it is the per-line state and the 32-line broadcast of retire, word and snoop events. |
| 6 | One test-plan cover point, `evict_alloc_c`, is not reached (`make coverage`). | It is argued unreachable by legal stimulus: an apply changes a window's enable, range or coherent bit only once no line of that window is held and the affected ports are idle, which `hb_apply_close` proves for the apply sequencer. The other steps of the argument are not proved. Listed in `dv/tests/cases/known_failures.list`. |
| 7 | `system_random` and `reconfig_random` see applies of up to 1,510 and 349 cycles. | Both run with backpressure on the ACE channels, outside the conditions of the 256-cycle target, and report their longest apply. |
| 8 | The error log record is checked against a window, not a cycle. | A device request error may reach the log anywhere from its AW or AR handshake to its B or first R beat, as the specification states, and a dropped write accepted before its stream's mark was sure to be set may log code 13 for none to all of its pieces, so `system_random` checks `ERR_COUNT` against a range there. |
| 9 | Two proofs are bounded: `hb_ingress_trk` at depth 16 and `hb_tracker` at full size at depth 10. | The ingress properties count bursts and beats across several queues, and an inductive proof needs per-ID counts over every queue that are not written yet (abc pdr proved none of the six in 17 minutes). A cover run shows each of its checks is reached within depth 16. The tracker is proved unbounded at 4 entries. |
| 10 | A device that holds BREADY low for long is felt by the other port: its writes wait once every tracker or line buffer is held, and its reads stop once `LIMITS.READ` reads wait for RACK. | The waiting writes keep their trackers and line buffers, their line's RACK waits for their commit, and RACK leaves in order. Both ports resume when BREADY rises, as the interface states, so it is no hang. A per-port reservation of trackers and lines would remove it. RREADY is isolated (`read_rready_low_other_port`). |
| 11 | The planted-bug table has 34 rows: 31 of the first 34 and 3 drawn later. | Three rows left the table because the registered snoop lookup removed their lines, and three snoop rows were drawn to replace them. Two rows are waived as equivalent with their reasons (m16, m33). |
| 12 | When two read pieces of the same address and shape are in flight at once, the read scoreboard checks a device beat's RRESP against the ACE read of either piece. | The two reads cannot be told apart at the ACE port. Data are still checked against the reference model, and every other beat against its own ACE read. |
