# Asansol-LB

Asansol-LB is a flowlet load-balancing engine for one 800 Gb/s ingress
pipeline of a leaf switch. Four lanes each take one packet descriptor per
cycle and return one of 64 uplinks exactly 16 cycles later, with no stall and
no drop. A flow keeps its path inside a flowlet. A new flowlet takes the least
congested live member of its group, judged by local byte-rate estimators and
by congestion fed back from the destination leaf, and otherwise the resilient
consistent-hash path. Groups of uplinks of mixed speeds share their traffic by
per-uplink weights. Each leaf measures the spread of one-way delay over the
paths from every source leaf, reports it back in the shim, and sets the gap of
a descriptor from the last report of its destination leaf. The RTL is
Verilog-2005 for the ASAP7 flow at 320 MHz.

```
 desc x4 ──> asl_hash ──> asl_flt (8 banks, write buffer, sweeper) ──┐   per lane
                                                                     v
 uplink_up, ADMIN_DOWN ──> asl_chg (snapshot, weights, tables, remap)  ──> asl_lane x4 ──> decision x4
                                                                     ^
 tx events x4 ──> asl_dre ──> asl_sel (2 tiles: max-merge, min tree) ─┘
 arrivals x4 ──> asl_fbrx ──> asl_ctb (from-leaf table, queues, ageing) ──> asl_sel
                     │ ├──> asl_skew (stamp windows, skew results) ──> asl_ctb pointer words
                     │ └──> asl_gap (report queue, gap tables, freshness) ──> asl_lane (gap G)
 pick req x4 ──> asl_fbtx (stamps, skew reports, pairs) ──> pick rsp x4
 APB4 <──> asl_csr (registers, counters, irq)        asl_age: timebase, init, epochs, stamps
```

## Features

- Four lanes, one decision per lane per cycle, fixed 16-cycle latency, no stall and no drop.
- 16K flowlet entries per lane in eight 2048x39 single-port banks, with a write buffer, in-flight forwarding and a sweeper that keeps timestamps from wrapping. Packets of one lane behave as if processed one at a time. A start takes the congestion choice only when the write buffer is sure to take its write, a dropped write marks its index, and a dropped hit write puts the flow's run key in a run with the time of that drop, so a flow keeps the path of its stored entry through writes that the banks cannot take, however long they are dropped. A write-buffer slot is never replaced while a lookup of its index is in flight. A lane with dropped writes is not settled, and until it settles its hash paths and tile choices keep to a base of the uplink status taken when it last was, walking past members that have fallen since, and a group whose standing members have all fallen takes its paths from up to four reserve levels that only lose uplinks, so a flow whose install was dropped keeps its path when other members fall or return. The exceptions are listed in section 5.11 of the specification.
- Programmable gap (1 to 3072 quanta) and quantum (64 ns to 4.096 us).
- 256 groups of 256 slots, atomic per-group commit from a shadow copy, and a weighted live member select for slots whose member is down.
- A weight of 1 to 15 for each uplink (WEIGHT0..7), taken by each descriptor with its status snapshot. The remap of a down slot member divides by the total weight of the live members, and the tiles share ties by weight with a pointer and run count for each group.
- 64 byte-rate estimators with round-robin decay, speed normalization for 100G to 800G uplinks and seven thresholds.
- A from-leaf table of remote metrics per leaf and path, fed by a 32-bit fabric shim, with merging write queues and exact ageing by epoch. Its scrub owns every eighth write cycle and takes a read port from tile 1 after five cycles of both tiles on its bank.
- A to-leaf table of the path congestion reported by each source leaf, with change bits and a pick pointer per leaf. Four valid-ready pick requests a cycle each return the next changed entry of their leaf, or a refresh, six cycles later, and one leaf can be picked in every cycle.
- Two selector tiles with rotating lane arbitration and weighted tie pointers for each group.
- An adaptive gap from measured path-delay skew. Decisions carry a 9-bit stamp (`dec_stamp`), pick responses carry stamps, skew reports or feedback pairs in the version 2 shim, every source leaf gets a window of path-class coverage and delay spread, and each descriptor takes min(GAP, max(GAP_MIN, skew + GAP_MARGIN)) for a destination leaf with a fresh report. An entry of another flow is still judged against GAP.
- APB4 registers (writes with no wait state and reads with one, apart from WIN_DATA and SKEW_INFO), 44 saturating counters and a level interrupt, with the register header `sw/include/asl_regs.h`.
- Three builds from one source: full, flowlets with hashing (`ASL_CONG=0`), and hashing only (`ASL_CONG=0`, `ASL_FLOWLET=0`).

The specification is `doc/interface.rst`, the test plan `doc/testplan.rst`, the review record `doc/design_review.rst`, and the synthesis, layout, gate-level and power method `doc/implementation.rst`.

## Release

This tree is release 1.2: release 1.1 (release 1.0 with the weighted multi-speed groups) with the adaptive gap from measured path-delay skew. The VERSION register (0x078) reads 0x00010002 (major version 1, minor version 2). The tree also carries the repairs of the built design in `doc/design_review.rst` section 10, among them a registered reset stage for each unit, since the release of the reset is now timed in every run, runs of dropped hit writes kept per run key with the time of the latest drop, write-buffer slots that a hit's write takes once they are older than GAP and no lookup of theirs is in flight, and up to four reserve levels of each lane. A flow whose install of a remap path is dropped keeps its path when other members of its group fall or return or a WEIGHT register is written (base vectors, base weights, standing vectors and reserve levels of each lane). T3 misses its write target at steady state (0.2886 flowlet writes a packet against 0.25), `make timing-quick` misses setup on data paths between units and has not been run on this RTL, `asl_flt`, `asl_lane` and the `asl_chg_lane` parent have no layout of this RTL, and the `asl_ctb_tol`, `asl_ctb` and `asl_chg` parents have no routed layout, so `make pnr` does not pass. T5, the adaptive gap's traffic figure, meets both its targets (0.0147% out-of-order deliveries against 0.1%, max/mean 1.023 against 1.15). T2W, the weighted traffic figure, misses its target (1.213 against 1.15), the adaptive gap takes 10.9% more cells against the plan's 3%, and the layout figures that miss, each with its best value, and the other open points are listed under known issues.

## Repository

| Folder | Contents |
| --- | --- |
| `rtl/` | top, units (`rtl/units/`), wrappers (`rtl/lib/`), localparam include files (`rtl/include/`), one `.f` file list per build |
| `dv/` | reference model, top-level and unit testbenches, bound SVA checkers, formal harnesses, mutant table, gate-level harness, lint waivers |
| `syn/` | OpenROAD flow configuration, constraints, port budgets, layout and power scripts |
| `doc/` | specification, test plan, design review, implementation |
| `sw/include/` | register header |
| `.ci/` | continuous-integration entry point |

## Building and testing

The test command, which `.ci/run` calls after installing its packages, is

```
make ci
```

It runs the targets marked CI below. Every target takes `BUILD=DIR` for its build folder and `JOBS=N` for its parallel jobs.

| Target | CI | Runs |
| --- | --- | --- |
| `make lint` | yes | Verilator `-Wall` and slang on each build |
| `make elab` | yes | Yosys structural checks on each build |
| `make test` | yes | unit and top-level tests with the bound assertions on, from random initial state, on fixed seeds; every test runs, and the tests listed in `dv/known_failures.txt` do not fail the target. A single test target (`make test-NAME`) fails when its test fails |
| `make formal` | yes | SymbiYosys proofs |
| `make mutants` | yes | the deliberate test faults of `dv/mutants/mutants.tsv`, each against its test on a copy of the tree |
| `make coverage` | yes | line and branch coverage of `rtl/` |
| `make equiv-chg_lane` | no | Yosys equivalence of the banked lane with the lane before the split, and its negative control (needs the git history) |
| `make synth` | no | flow synthesis and an unplaced slow-corner estimate |
| `make timing`, `make timing-quick` | no | placement, `repair_design` and slow-corner timing, with full or coarse global placement |
| `make pnr`, `make pnr-UNIT`, `make pnr-eco-UNIT` | no | layout of every unit, part and parent, going on past a failed run, then the table of every run, which fails on any miss, missing report or layout of other sources, and the reset check and block test of the `make synth` netlist (`make gate-xstart-top gate-block`); layout of one unit, part or parent; and a hold repair after routing (`syn/pnr_hold_eco.tcl`), which `make pnr` does not run and of the layouts in the tables only the `asl_chg_lane` parent of 8f3d541 used; it ran on the earlier layouts of `asl_csr` at 408e01b, the `asl_fbtx` parent at 7132328 and the `asl_chg_lane` parent at 4a08a51 |
| `make part-budget-PART` | no | port delays of a part from its routed parent, written to `syn/budgets/` |
| `make gate-*` | no | gate-level reset checks, block test and unit netlist tests (`gate-xstart`, `gate-block`, `gate-smoke`) |
| `make power` | no | T3 power of the block netlist at 10% and 100% load |

## Measured results

Each figure was measured by the make target in its row, on the design named in its row. "Release 1.2 netlist" is the `make synth` netlist of the release 1.2 RTL at commit b2a2a9c (664,552 cells, 285 RAM macros). The RTL of this tree differs from it in the skew window counter of `asl_age`, changed for the unit layout and proved equal on every output (`make formal-age_equiv`), and in the repairs of `doc/design_review.rst` section 10 (cover and drop marks of the flowlet store with runs of dropped hit writes and expired write-buffer slots, the sweeper's clear age, pick reads before the first clear, the interrupt clear of IRQ_STATUS bits 11 to 13, a registered reset stage for each unit, the base vectors, base weights, standing and reserve vectors of each lane with the walk of the remap path, and the registered clear of `asl_gap` and roll-over of the drop marks). "The 24d0a3b netlist" is the `make synth` netlist of the RTL at commit 24d0a3b (702,641 cells, 366,480 um2, 285 RAM macros), which differs from this tree's RTL only in `asl_lane`, `asl_chg_lane`, the flowlet store and the clear of `asl_gap`: it has no base vectors, base weights, standing or reserve vectors, it has the drop marks without run times or slot expiry, a fallback that ignores the age, a sweeper that leaves marked rows, a class rule that let a stored timestamp lag its flow by one quantum, and the clear of `asl_gap` from the APB write decode. No netlist of this tree's RTL has been made. "Release 1.1 netlist" is the `make synth` netlist of the release 1.1 RTL, without the adaptive gap (commit 4a08a51, 599,347 cells). "Release 1.0 netlist" is the `make synth` netlist of the release 1.0 RTL, without the weighted groups (562,539 cells). "Earlier netlist" is the `make synth` netlist of the RTL before two changes that are each proved equal to the RTL before them (563,787 cells): the member replicas of a lane in two banks (`make equiv-chg_lane`) and the `asl_csr` read select and window data taken from the held access (`make formal-csr_equiv`). Each top-level figure comes from one fixed seed.

| Figure | Requirement | Measured | Measured on | Make target |
| --- | --- | --- | --- | --- |
| T1 decisions per cycle, every packet a new flow | 4 | 4.000 | RTL | `make test-top_t1_full` |
| Latency | exactly 16 cycles | 16 on every decision of every test | RTL | `make test` |
| T2 max/mean normalized uplink utilization, one link at 40%, 70% load | at most 1.15 | 1.068 | RTL, full build | `make test-top_t2_full` |
| T2 max/mean, hashing only | none, for comparison | 2.974 | RTL, hash-only build | `make test-top_t2_hash_only` |
| T2W max/mean, members at 100G to 800G with weights 1, 2, 4 and 8, 70% load | at most 1.15 | 1.213, missed (see known issues) | RTL, full build | `make test-top_t2w_full` |
| T2W max/mean, hashing only | none, for comparison | 1.624 | RTL, hash-only build | `make test-top_t2w_hash_only` |
| T5 out-of-order deliveries, T2's fabric with spine base delays 0 to 8 us, idle times 1 to 64 us, 70% load, quantum 128 ns, adaptive gap with GAP_MIN 2 us and GAP 200 us | at most 0.1% of packets | 0.0147% (110 of 748,987 packets in a 2 ms window, 799,432 cycles in all), gaps in use 68 to 172 quanta at the window's end | RTL, full build | `make test-top_t5_full` |
| T5 max/mean normalized uplink utilization, same run | at most 1.15 | 1.023 | RTL, full build | `make test-top_t5_full` |
| T5 with ADAPT_EN clear, GAP 2 us and GAP 200 us | none, for comparison | 3.488% out of order and max/mean 1.066 at 2 us, 0.0000% and 1.043 at 200 us | RTL, full build | `make test-top_t5_gap2_full test-top_t5_gap200_full` |
| Tie choices of one group with a constant tied set, weights 1, 2, 4 and 8, other groups interleaved in the tile | exactly the weight shares over whole turns | 20, 40, 80 and 160 of 300, alone and interleaved | RTL, full build | `make test-top_weight_ties_full` |
| Tie choices with congestion narrowing the tied set to a part of the live members, weights 2 to 7, two groups in tile 0 | every choice in the tied set, the weight shares over whole turns, a single minimum leaving the tie state | met, 4,800 choices in tile 0 over 336 whole turns and 18 tied sets, 1,153 single minima followed by 877 tied choices | RTL, full build | `make test-top_wedge_cong_full` |
| T3 row reads per packet, four flows a lane in turn at full rate with one new flow in 20 descriptors of each lane (95% continuation), 64 ns quantum, counted over 30,000 cycles after a warm-up of A + L + 1 quanta (3,072 quanta, 62,912 cycles), so that the sweeper clears ended flows at the rate the workload ends them | at most 0.08 | 0.050 | RTL | `make test-top_t3_full` |
| T3 flowlet writes per packet, same workload | at most 0.25 | 0.2886, missed (see known issues), of which 0.2393 descriptor writes and 0.0493 sweeper clears of ended flows | RTL | `make test-top_t3_full` |
| T3 flowlet writes per packet, same workload at 10% load | none, T3 runs at full rate | 1.04 (see known issues) | RTL | `make test-top_t3_load10_full` |
| T3 selector use, same workload | at most 10% of cycles | 10.00% (continuation 0.9500, 1.000 tile cycles a start) | RTL | `make test-top_t3_full` |
| T4 failover, uplink status | at most 8 cycles | 8 | RTL | `make test-top_commit_traffic_full` |
| T4 failover, ADMIN_DOWN | at most 8 cycles | 8 | RTL | `make test-top_commit_traffic_full` |
| Incast on one from-leaf bank, AGE_PERIOD 2 | SCRUB_OVR zero, decisions and counters as the reference model | met, tile 1 refused once in 6.01 cycles, for one leaf and for two leaves of one bank | RTL | `make test-top_incast_full test-top_incast_pair_full` |
| Incast at AGE_PERIOD written as 1 | reads back 2, SCRUB_OVR zero, decisions and counters as the reference model | met over at least 40 epochs | RTL | `make test-top_incast_age1_full` |
| Incast with three saturated columns, three age periods spanning 1,048 cycles | SCRUB_OVR zero | met, 0, decisions and counters as the reference model | RTL | `make test-top_incast_scrub_edge_full` |
| Commit busy time at line rate, two groups alternating in one member macro | at most N+8 cycles, N = 15 at 200 Gb/s a lane (section 6.2) | last busy read at C+23, first free cycle at most C+15, over 48 commits | RTL | `make test-top_commit_line_rate_full` |
| Line and branch coverage of `rtl/` | 90% | 100% of 2,355 lines, 881 of 883 branches (99.8%), 7 exclusions with reasons; the two branches left are the implicit else at line 213 of `asl_ctb_queue.v` and at line 208 of `asl_gap_queue.v` | RTL | `make coverage` |
| Mutant table (deliberate test faults) | 30 faults killed, at most 2 waived | 100 rows, 95 killed, 2 waived with reasons, 3 proved equivalent; twelve rows drawn on the lines changed for the base weights, the reserve, slot expiry, runs of dropped hit writes, the registered mark roll-over and the registered clear of `asl_gap` (M100 to M111) killed, seven of them in the queue of `asl_gap`; the ten rows on the settled flag, the base and standing vectors, the standing set, the walk and the hit test (M90 to M99) killed, M95 left the table because the select of the standing set that it changed was rewritten, and M06 and M94 were given the text of their reformatted lines; 24 rows drawn on the adaptive gap lines, 23 of them still in the table; the eight rows on `asl_lane` and the flowlet store (M06, M08, M12, M13, M16, M18, M20 and M87) killed on this RTL; M32, M79, M75, M88 and M89 left the table because their lines are gone (the feedback valid tie-off of the build without congestion, the reset of the decision stamp delay line, which holds data only, the delayed clear of IRQ_STATUS bits 11 to 13, and the two lines of the timestamp lag of `asl_lane`) (`make formal-mutant_m49 formal-mutant_m56 formal-mutant_m59` for the equivalent rows) | RTL | `make mutants` |
| Weighted select at 16 paths (chosen member live, P(m) <= k < P(m) + w[m]) and remap modulo at 4 paths | proved | proved by k-induction (unbounded), 18 tasks | RTL | `make formal-chg_select` |
| Remap modulo for every dividend and every total weight 1 to 960, weighted select chain for every total weight | every result as section 6.3 | 62,980,096 and 703,120 checked, no error | RTL | `make test-chg_mod test-chg_wsel` |
| Flowlet store forwarding through the write buffer and the lane's write register, 16 entries | proved | proved by k-induction (unbounded) for GAP 1 to 2030 with no dropped write, the class of each view by the rule of section 5.3; GAP 2031 to 3072 not proved (see known issues), assumptions in `dv/formal/flt/flt.sby` | RTL | `make formal-flt` |
| A flow keeps its path through dropped flowlet writes: 40 new flows of one bank on lane 0 one a cycle and then again, and 60 at line rate (14 in 15 cycles) | every second packet on the uplink of the first | met, 0 of 40 flows moved with 22 writes dropped and 12 second packets taken by the fallback; 0 of 60 moved at line rate with 57 dropped; 0 of 8 continuing flows moved at GAP 3 with 49 timestamp writes of hits dropped | RTL, full build | `make test-top_keep_drop_full test-top_keep_drop_line_full` |
| An entry visited just under the clear age early in one pass and late in the next, both passes within the limit, 64 ns quanta, GAP 1000 | cleared before its timestamp wraps | met, the flow's next packet starts, and an entry past the clear age is cleared while its index is marked | RTL, builds with flowlets | `make test-top_sweep_wrap_pass_full test-top_sweep_wrap_pass_hash_flowlet` |
| An idle entry whose mark is set by other flows' dropped writes: GAP 400 with the flow back 1,300 quanta after its last packet, and GAP 1000 with the mark held past the wrap | the flow starts a flowlet, and its entry is cleared before the wrap | met, kind hash after a 66-flow burst on another bank that dropped the writes of its mark; entry cleared by age 4,090 and SWEEP_OVR 0 with three bursts | RTL, builds with flowlets | `make test-top_mark_idle_full test-top_mark_wrap_full` (and `_hash_flowlet`) |
| Class rule at the gap's edge: a flow back almost G + 2 quanta after its start at GAP 1 and GAP 4, and hits one quantum apart | a start, kind hash; every hit in a new quantum writes | met, 24 of 24 starts at each gap, FLT_WRITES up by 48 for 24 starts and 24 hits | RTL, builds with flowlets | `make test-top_gap_rule_full test-top_gap_rule_hash_flowlet` |
| A flow whose install of a remap path is dropped, when another member of the group falls: 40 new flows on slots of a down member, uplink 6 down five cycles later, the same flows again | every flow whose first uplink stays up keeps it | met, 0 of 33 flows moved with 12 installs dropped (0 of 32 in the build without congestion) | RTL, builds with flowlets | `make test-top_remap_drop_full test-top_remap_drop_hash_flowlet` |
| The same with the slot member returning, a member off every path returning, a member falling, and a member on a path falling and returning; and with the flows first stored on a member that falls and returns while their remap installs are dropped | no flow moves but those whose path fell, none back to a member that returned while the lane is unsettled | met, 0 moved in every variant, both builds with flowlets; 4 flows kept uplink 4 whose round 1 entries on uplink 3 were still fresh | RTL, builds with flowlets | `make test-top_remap_return_full test-top_remap_back_full` (and `_hash_flowlet`) |
| The lane settles after its marks roll out: probes of new flows whose slot member came back | remap path before the settle cycle, the slot member after it, as the model | met, settled in cycle 26,695, 20 probes before on their remap path and 21 after on uplink 0 (kind hash) | RTL, builds with flowlets | `make test-top_remap_settle_full test-top_remap_settle_hash_flowlet` |
| Traffic crowded on one or two flowlet banks with the members of group 0 falling and returning, 40,000 cycles | every decision as the model, reorder check | met, 188 status changes, 1,322 writes dropped, 279 packets after a dropped write of their flow across a status change all kept their path (278 of 278 without congestion) | RTL, builds with flowlets | `make test-top_remap_flap_full test-top_remap_flap_hash_flowlet` |
| A flow whose install of a remap path is dropped, when a WEIGHT write lands on the unsettled lane: 40 new flows on slots of a down member, WEIGHT0 0x14111111 five cycles later, the same flows again | every flow keeps its uplink | met, 0 of 40 moved with 22 writes dropped, 12 of them installs | RTL, builds with flowlets | `make test-top_remap_weight_full test-top_remap_weight_hash_flowlet` |
| The same when every member that stood at the lane's last settled cycle has fallen and another comes up: uplinks 4 and 6 up, 0 and 1 down, 40 flows on uplink 4, then uplink 2 up | every flow keeps uplink 4 | met, 0 of 40 moved, none to uplink 2, 12 installs dropped | RTL, builds with flowlets | `make test-top_remap_reserve_full test-top_remap_reserve_hash_flowlet` |
| The same when the reserve held uplinks of other groups: uplinks 0, 1 and 8 to 63 up at the settle, 4 and 6 up, 0 and 1 down, 40 flows on 4 or 6, then 4 and 6 down, 2 and 3 up, 40 other flows on 2 or 3 with installs dropped, then uplink 0 up | every flow of the second set keeps its uplink | met, 0 of 40 moved, 12 installs dropped, in both builds with flowlets | RTL, builds with flowlets | `make test-top_remap_level_full test-top_remap_level_hash_flowlet` |
| A flow whose hit writes are dropped for 2,400 quanta under a flood of bank 2, with 48-cycle pauses and as 2,047 continuing flows, then over 4,300 quanta, and with GAP lowered during the run | every packet of the flow, 100 quanta apart, keeps its uplink with kind keep | met, 24 of 24 and 24 of 24 with 21 and 24 of its writes dropped, 43 of 43 past 4096 quanta, 9 of 9 with the gap falling | RTL, full build | `make test-top_run_long_full` |
| An idle flow at a mark where four flows of other run keys have hit writes dropped under a flood, back 1,300 quanta after its one packet | a start on its hash path | met, kind hash, 22 of 26 returns of the other flows with their hit writes dropped, both builds with flowlets | RTL, builds with flowlets | `make test-top_run_alias_full test-top_run_alias_hash_flowlet` |
| GAP 16: a flow's slot that a lookup of the flow has read at age 16, with another flow's hit write due to replace it | the later packets of the flow, two quanta apart, keep its uplink | met, 3 of 3 kept, the other flow's write dropped | RTL, full build | `make test-top_wbuf_pin_full` |
| A continuing flow on a bank that new flows read in every cycle, back every 100 quanta 24 times, GAP 400 | every packet on the first uplink, kind keep | met, 24 of 24 kept, also past the clear age; 4 of its hit writes dropped before one took an expired slot, 49,068 writes dropped in all | RTL, builds with flowlets | `make test-top_mark_refresh_full test-top_mark_refresh_hash_flowlet` |
| An idle flow whose mark bit other flows' dropped writes keep set from 19 quanta after its packet, back after 1,300 quanta, GAP 400 | a start | met, kind hash on its slot member (uplink 3), 102 writes dropped at its mark bit | RTL, builds with flowlets | `make test-top_mark_stale_full test-top_mark_stale_hash_flowlet` |
| Lane hash path with the base and standing vectors, and the remap walk | as sections 6.3 and 6.4 | met, 339,666 descriptors of `asl_chg_lane` and 12,817,528 walks, no error | RTL | `make test-chg_base test-lane_walk` |
| Remap walk: result in the standing set and first at or above the start, and the same result over a subset that still holds it | proved | proved (stateless, every input), two negative controls fail; the select chain's equal result for equal inputs is not proved | RTL | `make formal-walk` |
| Lane class rule with two gaps (hit within G, collision within GAP), the hit write when the quantum changed, and the fallback limits of section 5.11 with a free mark and run time, against an abstract model | proved | proved by k-induction at depth 20 with congestion on and off; copies with G and GAP swapped and with G unused fail | RTL | `make formal-lane_gap` |
| Lane with its replicas in two banks, against the lane before the split | proved equal | proved (Yosys equivalence, RAM wrapper and unchanged submodules as black boxes); a copy with the bank select inverted fails | RTL before the weighted remap (39e0cb8 against d856c1a) | `make equiv-chg_lane` |
| Write buffer against its revision before the drain picks were made with and without the pushed entry | proved equal | proved by k-induction (unbounded), every output and register; a copy with one pick's push select inverted fails | RTL | `make formal-wbuf_equiv` |
| `asl_age` against its revision of the release 1.2 netlist (b2a2a9c), before the window tick count was held plus one | proved equal | proved by k-induction (unbounded), every output and register, SKEW_WINDOW 1 to 65535, the stamp delay line from equal power-up and from the 16th edge; a copy whose count restarts at 0 fails | RTL | `make formal-age_equiv` |
| `asl_csr` against its revision before the read select and window clean-up | proved equal | proved by k-induction (unbounded), window data compared while a request is pending; two planted faults fail | RTL | `make formal-csr_equiv` |
| A to-leaf change is cleared only by a pick that reports its metric or a later one | proved | bounded, 12 cycles, 1 bank of 2 rows by 16 tags, assumptions in `dv/formal/pick/pick.sby` | RTL | `make formal-pick` |
| A skew result's pending bit is cleared only by the pick group that carried its report, and is set again by a newer result | proved | bounded, 16 cycles, one bank of two leaves, no init and no arrivals, assumptions in `dv/formal/pend/pend.sby` | RTL | `make formal-pend` |
| Synthesis cells and area, full build | none | 702,641 cells, 366,480 um2, 285 RAM macros (664,552 cells and 361,799 um2 on the release 1.2 netlist, 599,347 cells and 272 macros on the release 1.1 netlist) | 24d0a3b netlist | `make synth` |
| Cells and macros of the adaptive gap | about 3% more cells, up to 13 more macros (plan budget) | 13 more macros, met; 10.9% more cells, missed (see known issues) | release 1.2 netlist | `make synth` |
| Synthesis unplaced WNS, slow corner | none, an estimate before buffering | -120.5 ps, on a fan-out of 396 (`u_fbrx` into `u_ctb`) that `repair_design` buffers | release 1.2 netlist | `make synth` |
| Placed WNS and TNS, slow corner, coarse placement, reset release timed | timing met at 320 MHz | setup WNS -270.5 ps, TNS -54,650.9 ps, 744 failing data endpoints (`asl_fbtx` into the to-leaf macros, APB `penable` through `asl_csr` into the age counters of `asl_gap`, the timestamp of `asl_age` into the drop-mark roll-over of `asl_flt`), missed (see known issues); recovery 1,718.8 ps and removal 63.1 ps over 22,165 endpoints, no reset path failing; 83,819 buffers from `repair_design` | 24d0a3b netlist | `make synth timing-quick` |
| Placed WNS and TNS, slow corner, coarse placement, reset release timed | timing met at 320 MHz | setup WNS -158.9 ps, TNS -32,786.6 ps, 487 failing data endpoints (APB `penable` through `asl_csr` into the age counters of `asl_gap`, `asl_fbtx` into the to-leaf macros, the timestamp of `asl_age` into the drop-mark roll-over of `asl_flt`, the lane into the flowlet RAM addresses), missed (see known issues); recovery 1,236.7 ps and removal 73.6 ps over 22,165 endpoints, no reset path failing; 694,773 cells, 84,149 buffers from `repair_design` | RTL at a9a922d (all five repairs, before the timestamp lag) | `make synth timing-quick` |
| Placed WNS and TNS, slow corner, coarse placement, reset release timed | timing met at 320 MHz | setup WNS -67.0 ps, TNS -818.4 ps, 23 failing data endpoints (lane to flowlet RAM address, `csr_flush` to the sweep engines, `asl_fbtx` to `asl_ctb`); recovery 900.6 ps and removal 62.1 ps over 20,041 endpoints, no reset path failing; 666,061 cells, 76,555 buffers from `repair_design` | RTL at 706d229 (every repair but the flowlet store's) | `make synth timing-quick` |
| Placed WNS and TNS, slow corner, coarse placement, reset false-pathed | timing met at 320 MHz | WNS 58.5 ps, TNS 0, no failing endpoint, 74,958 buffers from `repair_design` | release 1.2 netlist | `make timing-quick` |
| Placed WNS and TNS, slow corner, coarse placement | timing met at 320 MHz | WNS 53.7 ps, TNS 0, no failing endpoint | release 1.1 netlist | `make timing-quick` |
| Placed WNS and TNS, slow corner, coarse placement | timing met at 320 MHz | WNS 80.8 ps, TNS 0, no failing endpoint | release 1.0 netlist | `make timing-quick` |
| Layout runs routed, reset release timed | every net routed, no DRC violation | 17 runs, 0 unrouted nets, 0 DRC (`asl_hash`, `asl_fbrx`, `asl_age`, `asl_lane`, `asl_csr`, `asl_flt`, `asl_skew`, `asl_dre`, `asl_sel`, `asl_fbtx_pick`, `asl_ctb_decode`, `asl_ctb_arrival`, `asl_ctb_scrub_bank`, `asl_ctb_tol_arrival`, `asl_chg_bank` and the `asl_fbtx` and `asl_chg_lane` parents) | unit, part and parent layouts of this tree's RTL and that of the `asl_chg_lane` parent of the RTL at 8f3d541 | `make pnr-UNIT` |
| Layout worst setup slack, WC, reset release timed | no negative slack at 320 MHz | 39.9 ps (`asl_age`) | the same layouts | `make pnr-UNIT` |
| Layout worst hold slack, BC, reset release timed | no negative slack | 0.6 ps (`asl_hash`), and 7.9 ps for `asl_flt` with the register clock delay and the raised macro hold target after global routing (`doc/implementation.rst` sections 2.4 and 2.5); the `asl_chg_lane` parent met with 3.9 ps after its post-route repair (-1.1 ps before it, `make pnr-eco-chg_lane`), and no other run needed one | the same layouts | `make pnr-UNIT` |
| Layout recovery and removal slack, reset release timed | no negative slack | worst recovery 930.6 ps (`asl_sel`, WC), worst removal 8.2 ps (`asl_ctb_scrub_bank`, BC) | the same layouts | `make pnr-UNIT` |
| Layouts not made again since the reset release is timed | every net routed, no negative slack | `asl_gap` met, with `rst_n` a false path and no recovery or removal figure, so it is not signed off for this tree; the `asl_ctb_tol` parent has no routed layout | earlier RTL, named in `doc/implementation.rst` section 2.6 | `make pnr-UNIT pnr-eco-UNIT` |
| Reset from unknown state, block | control outputs low in reset and known in every cycle | met, 2,279 cycles, 64 decisions, with the three release cycles of the unit reset stages (2,278 with the two of the release 1.2 netlist) | 24d0a3b netlist | `make gate-xstart-top` |
| Reset from unknown state, `asl_csr` | as above | met, 83 cycles | synthesis (19,538 cells) and routed (25,710 cells) netlists of `asl_csr` of this tree | `make gate-xstart-csr gate-xstart-csr-final` |
| Block netlist top-level test | one top-level test passes | 0 mismatches over 10,488 rows, 20,910 decisions with their stamps (328 at an adaptive gap, 312 of them below GAP: 59 starts after an idle time above G + 1 within GAP + 1, 145 hits within G + 1, 8 collisions of another flow held by GAP + 1, 8 hits with ADAPT_EN clear after the same idle time, and 100 first packets of new flows; each of bits 0 to 11 of G decides a decision on every lane both at 1 and at 0), 3,253 pick responses (489 stamps, 30 skew reports), 11,553 arrivals (1,809 stamps, 14 skew reports), 89 register reads checked (SKEW_INFO among them), the release 1.1 cases of weights, ties and remaps kept, from unknown state through the three release cycles of the unit reset stages | 24d0a3b netlist | `make gate-block` |
| Top-level tests on unit layout netlists of this tree | reference model checks every decision | smoke (12,000 decisions) and random tests (204,608 decisions) passed on the routed `asl_csr`, `asl_lane`, `asl_flt` and `asl_fbtx` parent (its pick parts as RTL) of this tree, and the adaptive gap random test (`skew_random`, 510,969 decisions) on the `asl_fbtx` parent | unit layouts of this tree's RTL | `make gate-smoke-UNIT gate-random-UNIT gate-skew-fbtx` |
| Top-level tests on unit layout netlists, release 1.2 | reference model checks every decision | smoke, random and adaptive gap random test (`skew_random`, 510,516 decisions, stamps, reports and RAM faults) passed on the routed `asl_skew`, `asl_gap`, `asl_fbrx`, `asl_age`, `asl_lane`, `asl_fbtx_pick`, `asl_csr` and `asl_fbtx` parent (each after its hold repair, the parent with its pick parts as RTL); a copy of the routed `asl_gap` with bit 2 of lane 0's G held low (a deliberate test fault) failed `skew_random` at cycle 4,813, and a copy of the `asl_fbtx` parent with bit 2 of lane 0's pick stamp held low at cycle 4,513 | unit layouts of the release 1.2 RTL | `make gate-smoke-UNIT gate-random-UNIT gate-skew-UNIT` |
| Top-level tests on unit layout netlists | reference model checks every decision | smoke test passed on 12 unit netlists, random test on 8 of them. The weight tests (`weight_random` and `weight_ties`) passed on the routed `asl_csr`, `asl_sel` and `asl_chg_lane` parent of the release 1.1 RTL, with 411,491 decisions over 131,357 cycles on each | unit layouts, those of `asl_csr`, `asl_sel` (with its tie tables) and the `asl_chg_lane` parent (its banks as RTL) from the release 1.1 RTL, those of `asl_lane` and `asl_flt` from the release 1.0 RTL | `make gate-smoke-UNIT gate-random-UNIT gate-weight-UNIT` |
| T3 power at 10% load, TT corner, unplaced | printed | 487 mW, of which 465 mW RAM macros (461 mW on the release 1.1 netlist) | release 1.2 netlist | `make power` |
| T3 power at 100% load, TT corner, unplaced | printed | 514 mW, of which 465 mW RAM macros (488 mW on the release 1.1 netlist) | release 1.2 netlist | `make power` |

The layout, gate-level and power figures are broken down in `doc/implementation.rst`.

## Known issues

- The single minima of the block test on the release 1.1 netlist (`make gate-block`) come from leaf-to-leaf feedback, with the local estimators only raising the loaded uplinks, so no gate-level choice has a single minimum set by the local estimators alone.
- T2W misses its target with max/mean 1.213 against 1.15 (`make test-top_t2w_full`, listed in `dv/known_failures.txt`), because the worst uplinks are 100G members loaded by flows kept inside their flowlets, while the congestion choices are shared nearly evenly by weight (other seeds and the designs tried in `doc/testplan.rst` section 2.1).
- `make formal-csr_equiv` leaves out transfers to WEIGHT0..7 and the adaptive gap events, which the earlier revision of `asl_csr` does not have. Those registers and the set and clear of IRQ_STATUS bits 11 to 13 are checked by the unit tests and the bound assertions only.
- `make timing` (full global placement) stopped twice in the flow's macro placement on the release 1.1 netlist (MPL-0040) and was not run on the release 1.2 netlist, so every placed figure comes from the coarse placement of `make timing-quick` (`doc/implementation.rst` section 1.1).
- The adaptive gap misses the plan's cell budget with 10.9% more cells than the release 1.1 netlist (664,552 against 599,347, `make synth`) against about 3%, mostly because the freshness state of `asl_gap` is held in flops, while its 13 macros are within the budget (`doc/implementation.rst` section 1.2).
- T5 does not separate the feature from a fixed gap, because with ADAPT_EN clear and GAP 200 us the same fabric also meets both T5 targets (`make test-top_t5_gap200_full`), as congestion choices at flowlet starts keep the balance without re-pathing, while the 2 us fixed gap reorders packets (`make test-top_t5_gap2_full`).
- The gap tables and the skew result slots are not cleared by reset, and a report that arrives in the cycle before an init start or before the cycle of a write that changes STAMP_SHIFT is lost without a GAP_DROP count, while one that arrives in that cycle is kept (section 12.5).
- `make formal-lane_gap` proves the class rule for the two gaps on the lane alone at four store slots, assuming the store behaviour that `make formal-flt` proves with GAP constant, so lane and store are not proved together for a changing GAP, and the build without flowlets and entries cleared by the sweeper are not in the lane proof.
- `make test-lane_flt` and `make test-lane_gap` share one build of the lane and flowlet store. Every series crosses the timestamp wrap (in `lane_flt` 143 windows reach below 0 and 284 lookups find an entry written before the wrap, 32 of them held; in `lane_gap` 30 and 60, none held), but no entry grows older than 2,047 quanta after an init, so neither bench reaches the sweeper's clear. GAP stays at 40 quanta or less, and at 20 or less with an adaptive value.
- The detailed routing of `asl_flt` peaks at 23.1 GB at four threads (`make pnr-flt`), because the router holds the work of a quarter of its 291 by 291 um die at a time, so the unit needs a 24 GB machine to itself and routes at four threads at most. A smaller die for its eight macros has not been tried (`doc/implementation.rst` section 2.7).
- `PNR_WORK` is formed from `BUILD` relative to the tree, so a make call with an absolute `BUILD` must give `PNR_WORK` as well for the layout and gate-level rules.
- The T3 power figures (`make power`) come from a test that writes no WEIGHT register and leaves CTRL.SKEW_EN and CTRL.ADAPT_EN clear, so every weight stays 1, `asl_skew` and `asl_gap` are idle apart from the decision stamps, and the power of the weighted groups and of the adaptive gap in use is not measured.
- The `asl_ctb_tol` parent (`make pnr-ctb_tol`) has no routed layout, so `make pnr` fails there and at the `asl_ctb` parent. Its earlier runs stopped in detailed placement, global routing and global placement around its macros, with its best figures hold met after clock tree synthesis and 0.1 ps of WC setup slack on estimated parasitics. On its floorplan of 294 by 308 um global placement ended with 4,310 estimated routing overflow and the run was stopped after clock tree synthesis for memory, with no global route (`doc/implementation.rst` section 2.7).
- The logic of `asl_ctb` and `asl_chg` outside their parts has no layout (`asl_ctb` 10,952 cells, 281 flops, 33 ports; `asl_chg` 27,872 cells, 2,213 flops, 29 ports, `make outside-ctb outside-chg`). Their parent runs (`make pnr-ctb pnr-chg`, run last by `make pnr`) are set up but have not been run, their hold settings are untried, the `asl_ctb` die was set out for the earlier 330 by 624 um `asl_ctb_tol`, and the merged GDS of `asl_ctb` would hold two different cells named `asl_ctb_arrival` (the part and the VALUE_W 3 copy inside `asl_ctb_tol`), so the port delays of their parts are not checked against a parent (`doc/implementation.rst` section 2.7).
- `asl_chg_bank` takes its maximum port delays from the routed `asl_chg_lane` parent of the release 1.1 RTL (`make part-budget-chg_bank pnr-chg_bank`, met) but keeps the block's minimum delays, because the release 1.0 parent left it 174.7 ps short of hold. The parent of this tree was laid out with this bank (`make pnr-chg_lane pnr-eco-chg_lane`, met), and the budget was not taken again from it (`doc/implementation.rst` sections 2.3 and 2.6).
- `asl_fbtx_pick` takes its maximum port delays from the routed `asl_fbtx` parent of the release 1.0 RTL (`make part-budget-fbtx_pick pnr-fbtx_pick`, met with 227.0 ps of WC setup and 16.6 ps of BC hold slack) and keeps the block's minimum delays, because the parent of this tree (`make pnr-fbtx`, met) was laid out with that part and its delays were not taken again from it.
- The other parts take the block's 800 ps port delays, because only `asl_chg_bank` and `asl_fbtx_pick` have a routed parent.
- `asl_hash` and `asl_sel` keep only 0.6 ps and 0.1 ps of routed BC hold slack (`make pnr-hash`, and `make pnr-sel` on the release 1.1 RTL; its layout of this tree keeps 5.4 ps), because the 50 ps clock uncertainty of the SDC also applies to hold (`doc/implementation.rst` section 2.5).
- `asl_sel` with its tie tables (`make pnr-sel`, 28,892 cells after synthesis) and `asl_gap` (`make pnr-gap`, 44,866 in its unit synthesis) are past the 20,000 cells at which units are laid out in parts and were laid out whole, so their detailed routings need 16.2 and 13.2 GB at six threads and finished only with no other large layout beside them (`doc/implementation.rst` section 2.7).
- A planted fault in bit 0 of lane 1's adaptive gap G (a deliberate test fault on a copy of the release 1.2 netlist) has not been run to the block test's batch for the bits of G (`make gate-block`), because both runs were stopped for memory before row 9,341, where that batch starts (`doc/implementation.rst` section 3.2).
- The block netlist has passed one top-level test in Icarus (`make gate-block`) and none of the tests of `make test`, because its Verilator build takes hours here.
- The flowlet-store proof runs at 16 entries and assumes no init clear, no write-buffer drop, a timestamp that moves at most one quantum a cycle, a constant gap of 1 to 2030 quanta and no wrap, so those cases, the cover rule and the drop marks are covered by simulation and the bound assertions only. GAP 2031 to 3072, which holds every GAP whose clear age is GAP rather than 2047, is left out because the harness judges staleness at the current timestamp, which a descriptor in flight may trail by up to 16 quanta. The proof also takes every lane write as stamped with the current timestamp, and assumes that no push replaces an expired slot, which cannot happen at 16 entries. `make formal-wbuf_equiv` assumes away the one push that the older revision drops and the current one stores, a hit's write of a new index into a full buffer with an expired slot, so slot expiry and replacement are covered by simulation and the bound assertions only (`make test-flt_unit test-lane_flt`). `make formal-lane_gap` takes the cover flag, the mark flag, the run flag and the run age as free inputs, so the runs of `asl_flt_mark` and their run keys are covered by simulation and the bound assertions only (`make test-flt_unit test-lane_flt`).
- The pick proof is bounded at 12 cycles on a reduced table with at most one arrival a cycle, no init clear and no parity errors, and its harness opens pick reads from cycle 1, so the full table, the reads before cycle 136 after reset and other cases are covered by simulation and the bound assertions only.
- The 285 RAM macros take 465 mW at both T3 loads, because the platform's stand-in Liberty views charge the clock pin's internal power in every cycle whatever the chip enable does.
- 2,601 register bits (mainly the `asl_fbtx` tables, idle in T3) take propagated activity in `make power`, because the mapper does not follow their arrays, and the mapping has not been checked against a gate-level simulation.
- At 10% load T3 writes 1.04 flowlet entries a packet (`make test-top_t3_load10_full`, 0.99 from descriptors and 0.05 from the sweeper), because the packets of a flow are then 40 cycles (125 ns) apart, nearly two 64 ns quanta, so nearly every hit finds a new quantum and rewrites its timestamp.
- The 40% uplink of the T2 fabric must be given a SPEED code at or below its capacity (200G), because with 400G the saturated link reads as lightly loaded and draws traffic (max/mean 18.7, `make test-top_t2_speed400_full`).
- The T3 selector figure sits at the 10% limit by construction, because at exactly 95% continuation four lanes start 0.2 flowlets a cycle, which fill two tiles 10% of the time.
- A commit stays busy for up to 23 cycles at line rate (section 6.2 of the specification, 23 measured by `make test-top_commit_line_rate_full`), because a lane that reads a different word of one member-table macro in every cycle holds it off.
- Commit busy time is not covered for descriptors delivered faster than their frames' wire time, because its bound relies on a cycle without a member-table read at least once in 15 cycles.
- A from-leaf bank that both tiles read in every cycle gives up one tile 1 grant in six cycles (TILE_RSV, section 8.1, `make test-top_incast_full`), because the scrub takes a read port from tile 1.
- Below about 170 MHz (clock periods above 5.9 ns) a saturated from-leaf column can make a scrub pass overrun (SCRUB_OVR) at AGE_PERIOD 2, the smallest period in force (section 8.4), where the reference model stops comparing SCRUB_OVR.
- `make test-top_incast_age1_full` keeps SCRUB_OVR at zero even with a one-tick period, so a period of 1 in force would be caught there only by the AGE_PERIOD read-back and the decisions against the model.
- A saturated from-leaf column drops about one write in eight (CTB_DROP), because its queue does not write in scrub cycles.
- The remote leaves of the T2 and T5 fabric model run only the to-leaf table, the feedback pick and a table of the pairs in the block's responses, not the whole reference model, and they measure every stamp of the block (no one-a-cycle skip), store a result in the cycle it is measured and number windows in their own clocks.
- The write-buffer drain cycles are checked through FLT_WRITES only within the read window of section 9.2 (the count after cycle t-4 to the count after cycle t), so a drain moved by up to four cycles is seen only through later decisions and drops.
- A sweep pass first over its limit in a restart cycle is tested at a flush's first clear cycle, at the end of an idle pass and under GAP writes that lower the limit (`make test-top_sweep_restart_full test-top_sweep_gap_full`), and a GAP raise in a restart cycle is not tested (the other limits in `doc/testplan.rst` section 5).
- The sweeper's skip of an expired entry with a parity error is tested only on a lane without other traffic and with flips of bits other than valid and ts (`make test-top_sweep_parity_full`).
- SCRUB_OVR and its interrupt bit are compared only with zero, while every three age periods span more than 1,040 cycles (section 8.4), because the specification bounds the scrub's cycles without fixing them. No top-level test makes a pass overrun, and most tests end before a fourth epoch advance.
- CTB_DROP and TL_DROP meet the read rule of section 9.2 (data taken four cycles after the drop) with no cycle to spare (`make test-top_bound_drops_full`), so their path through `asl_csr` cannot take another register.
- The two coverage branches left, the else of a loop bound in `asl_ctb_queue.v` and the same else in `asl_gap_queue.v`, are not reached, because four lanes and a four-entry queue never get there, and they are not excluded.
- `asl_gap_queue.v` repeats the logic of `asl_ctb_queue.v` with one more input, which empties the queue for the cycle after a registered clear, instead of both units sharing one queue module with that input.
- `asl_flt` (slot pins, run keys with the latest drop and the exact run age) and `asl_lane` (fallback through the run age, hit writes that set valid) have not been laid out with this tree's RTL, so their layout rows and figures are of the RTL before these changes, and no timing of the new logic has been measured.
- The `asl_chg_lane` parent has no routed layout of this tree's RTL, which adds the base and standing vectors, the base weights and the four reserve levels of each lane, so `make pnr` does not reach its table row or the `asl_chg` parent. Its run of this RTL (`make pnr-chg_lane`) met hold (9.0 ps) and setup (126.8 ps at WC) on the global-route estimate, but its first detailed routing was killed for memory beside a test build and the second had not finished. Its layout in the tables is of the RTL at 8f3d541 (`make pnr-chg_lane pnr-eco-chg_lane`, met after the post-route repair, which `make pnr` does not run), and `make timing-quick` has not been run with the new select of the standing set, which lies on the path from the member macros to the tiles.
- The layout of `asl_gap` has not been made again since the release of the reset is timed, so it has no recovery or removal figure and is not signed off for this tree (`doc/implementation.rst` sections 2.6 and 2.7).
- T3 misses its write target at steady state with 0.2886 flowlet writes a packet against 0.25 (`make test-top_t3_full`, listed in `dv/known_failures.txt`), of which 0.2393 are descriptor writes and 0.0493 sweeper clears of ended flows. With four flows a lane in turn at full rate, the packets of a flow are 12.5 ns apart, so about one packet in five of a continuing flow finds a new 64 ns quantum and rewrites its timestamp, as the class rule requires, and every ended flow's entry is cleared once before its timestamp wraps. A class rule that lets the stored timestamp lag by one quantum meets the target (0.189 on the same workload) but keeps paths almost two quanta past the gap, against the flowlet rule.
- A flow whose install of a remap path is dropped still moves when its path was taken from the open reserve level while the lane held four closed levels and another member of its group then comes up (section 5.11 of the specification). `make test-chg_base` holds four levels and checks the limit against its reference; no top-level test reaches it.
- While a lane is unsettled, a member that comes back up takes no new hash path or tile choice of that lane while another member of its group still stands (or, once the reserve is in use, while a reserve member stands) until the lane settles, more than twice GAP after its last dropped write, and a flow whose path fell and came back is started afresh. A WEIGHT write changes no remap start of an unsettled lane until it settles. The effect on load balance was not measured: T2 and T5 traffic drops no write, and `make test-top_remap_flap_full` counts moves, not balance.
- The checks of `tb_corner.cpp` and `tb_wedge.cpp` compute the hash path from the live vector, which is the rule of a settled lane only. Their tests pass, and they check nothing on an unsettled lane. The expanded remap check of `weight_random` counts settled remaps only.
- `make formal-walk` proves the walk alone. That the select chain gives one start for equal inputs did not close in five minutes at 8 or 16 paths and is not proved, and the update of the base and standing vectors is checked by the bound assertions of `dv/sva/asl_chg_sva.sv` in simulation only.
- Runs are kept per 8-bit run key, a fold of H0[30:0], so an idle flow whose start takes the fallback is kept past its gap while another flow with the same key has hit writes dropped less than its gap apart (section 5.11 of the specification, `make test-lane_flt`). Three more effects of the run rule were found by the reference model's tests of this RTL and are not mended. They make `make test-top_wbuf_drop_full test-top_wbuf_drop_hash_flowlet test-top_wbuf_drop_cong_full test-top_remap_flap_full test-top_remap_flap_hash_flowlet` fail on the testbench's own checks, with the model and the RTL giving the same decisions, and these five are listed in `dv/known_failures.txt`. First, the run tests look at no valid bit, so an entry that was never written has the key of a zero tag, and a new flow at that index collides through another flow's run with that key instead of installing (346 of 346 fallback collisions of `top_wbuf_drop_full`). Second, the write of such a collision keeps the entry's timestamp, so its slot is expired at once and can be replaced, the contended bit is lost, and the flow's next packet takes a congestion choice inside its gap (`top_remap_flap_full`, twice). Third, a flow whose stale own entry made it start, and whose install was dropped, takes back that entry's path at its next packet when a flow with its key begins a run in between (`top_remap_flap`, both builds). Taking the run tests only for written entries, aging a slot from its last push, and a floor per key for young runs would mend them, and none of these is made.
- A descriptor in flight when GAP falls below 2047 can find an entry cleared by the sweeper under the new clear age that its own GAP still holds (section 5.8). This was found by reasoning and is not tested.
- `make power` was not run on the 24d0a3b netlist or on this tree's RTL, so the T3 power rows are those of the release 1.2 netlist with the earlier T3 workload, whose window followed a 3,000-cycle warm-up. The power target now runs `t3` with its warm-up of 62,912 cycles before the window.
- A formal task list that fails can hold `make formal-lane_gap` until its wall-clock guard: after two tasks failed on a copy with the old class rule, SymbiYosys waited on a solver process that had ended and started none of the other four tasks, so that run was stopped by hand. It still reports a failure, never a pass.
- Starts that are not covered or are marked take the hash path instead of a congestion choice, so traffic that fills a lane's write buffer on one bank loses congestion choices on that lane. The effect on T2 and T5 traffic, which does not fill the buffer, was not measured apart from those tests passing.
- Placed timing of the block misses setup in all three runs with the reset release timed (`make synth timing-quick`): by 67.0 ps at 23 endpoints on 706d229, by 158.9 ps at 487 endpoints on a9a922d and by 270.5 ps at 744 endpoints on the RTL at 24d0a3b. Every failing endpoint is a data path between units and none is on the reset: APB `penable` through `asl_csr` into the age counters of `asl_gap`, the tag stage of `asl_fbtx` into the to-leaf macros, the quantum register of `asl_age` into the drop-mark roll-over of `asl_flt`, and on the earlier RTL the lane's push into the flowlet RAM addresses. Which paths fail changes with the coarse placement of the units. Of the RTL changes at the unit boundaries that would close them, the clear of `asl_gap` taken from a flop (proved equal on every output, `make formal-gap_equiv`) and the drop-mark roll-over decided a cycle ahead are made, the register stage in front of the to-leaf macros is not, and no block run has been made with them (`doc/implementation.rst` section 1.3).
