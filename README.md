# Asansol-LB

Asansol-LB is a flowlet load-balancing engine for one 800 Gb/s ingress
pipeline of a leaf switch. Four lanes each take one packet descriptor per
cycle and return one of 64 uplinks exactly 16 cycles later, with no stall and
no drop. A flow keeps its path inside a flowlet. A new flowlet takes the least
congested live member of its group, judged by local byte-rate estimators and
by congestion fed back from the destination leaf, and otherwise the resilient
consistent-hash path. The RTL is Verilog-2005 for the ASAP7 flow at 320 MHz.

```
 desc x4 ──> asl_hash ──> asl_flt (8 banks, write buffer, sweeper) ──┐   per lane
                                                                     v
 uplink_up, ADMIN_DOWN ──> asl_chg (snapshot, group tables, k-th live) ──> asl_lane x4 ──> decision x4
                                                                     ^
 tx events x4 ──> asl_dre ──> asl_sel (2 tiles: max-merge, min tree) ─┘
 arrivals x4 ──> asl_fbrx ──> asl_ctb (from-leaf table, queues, ageing) ──> asl_sel
 pick req x4 ──> asl_fbtx ──> pick rsp x4
 APB4 <──> asl_csr (registers, counters, irq)        asl_age: timebase, init, epochs
```

## Features

- Four lanes, one decision per lane per cycle, fixed 16-cycle latency.
- 16K flowlet entries per lane in eight 2048x39 single-port banks, with a
  write buffer, in-flight forwarding and a sweeper that keeps timestamps from
  wrapping. Packets of one lane behave as if processed one at a time.
- Programmable gap (1 to 3072 quanta) and quantum (64 ns to 4.096 us).
- 256 groups of 256 slots with atomic per-group commit from a shadow copy, and
  the k-th live member select for slots whose member is down.
- 64 byte-rate estimators with round-robin decay, speed normalization for
  100G to 800G uplinks and seven thresholds.
- A from-leaf table of remote metrics per leaf and path, fed by a 32-bit
  fabric shim, with merging write queues, exact ageing by epoch and a scrub
  that owns every eighth write cycle.
- A to-leaf table of the path congestion that each source leaf reports, with
  change bits and a pick pointer per leaf. Four valid-ready pick requests a
  cycle each return the next changed entry of their leaf, or a refresh, in a
  feedback pair six cycles later, with clears and pointers forwarded so that
  one leaf can be picked in every cycle.
- Two selector tiles with rotating lane arbitration and rotating tie pointers.
- APB4 registers, 34 saturating counters and a level interrupt. The register
  header is `sw/include/asl_regs.h`.
- Three shipped builds from one source: full, flowlets with hashing
  (`ASL_CONG=0`), and hashing only (`ASL_CONG=0`, `ASL_FLOWLET=0`).

The specification is `doc/interface.rst`. The review record is
`doc/design_review.rst` and the test plan `doc/testplan.rst`.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | top, units under `rtl/units/`, wrappers under `rtl/lib/`, localparam include files under `rtl/include/`, one `.f` file list per build |
| `dv/` | reference model (`dv/model/`), top-level testbench (`dv/tb/`), unit testbenches (`dv/unit/`), bound SVA checkers (`dv/sva/`), formal harnesses (`dv/formal/`), mutant table (`dv/mutants/`), lint waivers (`dv/lint/`) |
| `doc/` | specification, design review, test plan |
| `syn/` | OpenROAD flow configuration, constraints and timing script |
| `sw/include/` | register header |

## Running

The test command, which `.ci/run` calls after installing its packages, is

```
make ci
```

It runs `make lint` (Verilator `-Wall` and slang on each build), `make elab`
(Yosys structural checks on each build), `make test` (unit and top-level
tests, with the bound assertions on, from random initial state, on fixed
seeds), `make formal` (SymbiYosys proofs), `make mutants` (the deliberate
faults of `dv/mutants/mutants.tsv`, each run against its test on a copy of
the tree) and `make coverage`.

The implementation targets are not part of CI. `make synth` runs the
OpenROAD flow's synthesis and an unplaced slow-corner estimate. `make timing`
then takes the netlist through the stock floorplan, global placement and the
flow's `repair_design`, and prints WNS, TNS and the 30 worst endpoints at the
slow corner. `make timing-quick` does the same after a coarse global
placement with the macros left movable, for when the stock placement does not
fit the time.

## Measured results

The figures below were measured by the make target named in each row. Each
top-level figure comes from one fixed seed.

| Target | Requirement | Measured | Make target |
| --- | --- | --- | --- |
| T1 decisions per cycle, every packet a new flow | 4 | 4.000 | `make test-top_t1_full` |
| Latency | exactly 16 cycles | 16 on every decision of every test | `make test` |
| T2 max/mean normalized uplink utilization, one link at 40%, 70% load | at most 1.15 | 1.071 (hash-only build 2.551) | `make test-top_t2_full test-top_t2_hash_only` |
| T3 row reads per packet at 95% continuation | at most 0.08 | 0.050 | `make test-top_t3_full` |
| T3 flowlet writes per packet | at most 0.25 | 0.239 | `make test-top_t3_full` |
| T3 selector use | at most 10% of cycles | 10.00% (continuation 0.9500, 1.000 tile cycles a start) | `make test-top_t3_full` |
| T4 failover | at most 8 cycles | 8 (status), 8 (ADMIN_DOWN) | `make test-top_commit_traffic_full` |
| Line and branch coverage of `rtl/` | 90% | 100% of 1,167 lines and 440 branches, 6 exclusions with reasons | `make coverage` |
| Mutant table | 30 faults killed, at most 2 waived | 28 killed, 2 waived with reasons | `make mutants` |
| k-th live select and remap modulo at 4 paths | proved | proved by k-induction (unbounded) | `make formal-chg_select` |
| Flowlet store forwarding through the write buffer, 16 entries | proved | proved by k-induction (unbounded), with the assumptions listed in `dv/formal/flt/flt.sby` | `make formal-flt` |
| A to-leaf change is cleared only by a pick that reports its metric or a later one | proved | bounded, 12 cycles from reset, at 1 bank of 2 rows by 16 tags, with the assumptions listed in `dv/formal/pick/pick.sby` | `make formal-pick` |
| Synthesis, full build, slow corner | timing met at 320 MHz | 399,551 cells, 302,016 um2; unplaced timing not met (see known issues) | `make synth` |

In the T2 run the fabric model spreads 64 uplinks over eight spines with
marking queues, and 48 remote leaves return feedback pairs in the shim of
their reverse traffic. Each forward packet carries the block's own pick
response as its shim, and a remote leaf sends its reverse traffic on the
uplink that the block's feedback pairs show least congested. The flow mix is
bounded Pareto (alpha 1.2, 2 KB to 4 MB) with Poisson arrivals.

## Known issues

- Timing at 320 MHz is not shown. `make synth` completes, but the timing of
  the unplaced netlist is dominated by unbuffered high-fanout nets (the
  worst path crosses a 997-sink epoch net into the from-leaf decay table, at
  -2.34 ns), and the design (about 400,000 cells) was not placed. Placement
  with buffer repair and `make pnr` were not run.
- The flowlet-store proof assumes no init clear, no write-buffer drop, a
  timestamp that moves by at most one quantum a cycle, a constant gap and no
  timestamp wrap, and runs at 16 entries. Those cases are covered by
  simulation only.
- The gate-level check (the synthesized netlist through one top-level test,
  and out of reset from X in Icarus) and the OpenSTA power figures of T3 at
  10% and 100% load were not run.
- In the T2 fabric the 40% uplink must be given the SPEED code at or below
  its capacity (200G). With the code rounded up to 400G the saturated link
  reads as lightly loaded and draws traffic: max/mean 17.2
  (`make test-top_t2_speed400_full`).
- The T3 selector figure sits at the 10% limit by construction: at exactly
  95% continuation four lanes start 0.2 flowlets a cycle, which fill two
  tiles 10% of the time.
- A lane that reads a different word of one member-table macro in every
  cycle (descriptors alternating between two groups whose slots share a
  macro) still holds a commit busy for as long as it does so. Reads that
  repeat one word no longer do (section 6.2 of the specification gives the
  bound), and COMMIT_WAIT counts the cycles a commit waits.
- The from-leaf scrub reads a bank only in cycles that the tiles leave free,
  so a bank that both tiles read in every cycle for a whole pass is never
  scrubbed, its stamps wrap and old metrics read as fresh. The unit test
  `make test-ctb_read_starve` shows it and is listed in
  `dv/known_failures.txt`. A reserved scrub read cycle would close it, at the
  cost of a tile grant in those cycles.
- With AGE_PERIOD 1 at 320 MHz a saturated from-leaf column can still make a
  scrub pass overrun (counted in SCRUB_OVR). From AGE_PERIOD 2 a pass always
  ends in time (section 8.4 of the specification).
- A saturated from-leaf column now drops about one write in eight, counted in
  CTB_DROP, because its queue does not write in scrub cycles.
- The pick proof is bounded at 12 cycles and runs at a reduced table size
  with at most one arrival a cycle, no init clear and no parity errors. The
  full-size table and the other cases are covered by simulation only.
- The remote leaves of the fabric model run only the to-leaf table, the
  feedback pick and a table of the pairs that the block's responses carry,
  not the whole reference model.
- The write buffer's drop (WB_DROP) has no top-level test, because the
  reference model does not predict the buffer's timing. The unit test
  `make test-flt_unit` fills the buffer and checks the drop.
