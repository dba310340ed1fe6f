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
  that owns every eighth write cycle and takes a read port from tile 1 after
  five cycles of both tiles on its bank.
- A to-leaf table of the path congestion that each source leaf reports, with
  change bits and a pick pointer per leaf. Four valid-ready pick requests a
  cycle each return the next changed entry of their leaf, or a refresh, in a
  feedback pair six cycles later, with clears and pointers forwarded so that
  one leaf can be picked in every cycle.
- Two selector tiles with rotating lane arbitration and rotating tie pointers.
- APB4 registers, 35 saturating counters and a level interrupt. The register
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

### Place and route

The block (about 588,000 cells) is laid out one unit at a time, because a
run of that size does not fit the memory of the build machines. Every run
takes `syn/config.mk` and `syn/constraints.sdc`, with `ASL_UNIT` naming the
top, and keeps the unit's full widths and table depths. Units too large to
route here whole (`asl_ctb`, `asl_chg` and `asl_fbtx`) are laid out in
parts, each a submodule run as its own top with the parameter values of its
instances: `asl_ctb_arrival` (the arrival decode, merge queues and drop
registers of one bank), `asl_ctb_tol_arrival` (the same for the to-leaf
table, VALUE_W 3), `asl_ctb_decode` and `asl_ctb_scrub_bank` (the scrub
engine of one bank) for `asl_ctb`, `asl_chg_lane` for `asl_chg`, and
`asl_fbtx_pick` for `asl_fbtx`. `asl_flt` is laid out as one instance with
its eight macros.
The logic of a unit outside its parts is laid out in a parent run, with
each part as a hard macro built from the part's routed layout. Parent
runs are set up for `asl_fbtx` and `asl_ctb_tol` (see below), and the logic
of `asl_ctb` and `asl_chg` outside their parts has no layout run.

Every unit has the block's `clk` and `rst_n`, so the block's clock,
uncertainty and port delays apply. In a unit run the port delays are
referred to one of the unit's register clock pins, because the ports face
flops of sibling units on the same clock tree. Referred to the ideal clock,
every input that goes straight to a flop misses hold by the whole insertion
delay. A part without a register (`asl_fbtx_pick`, `asl_ctb_decode`) is
timed against a virtual clock. A part whose ports face its parent's own
flops sets its maximum port delays in `config.mk` (`ASL_PORT_DELAY_*`, with
the reason beside each).

```
make pnr-hash JOBS=2                  # one unit, asl_hash
make pnr-eco-flt JOBS=2               # hold repair on a finished unit layout (needs the route's memory)
make pnr-abstract-fbtx_pick JOBS=2    # LEF and WC and BC models of a routed part
make pnr-fbtx JOBS=2                  # parent run, asl_fbtx with its parts as macros
make pnr-ctb_tol JOBS=2               # parent run, asl_ctb_tol with its 64 queues as macros
make pnr JOBS=2                       # every unit and part, then the parents
```

`make pnr-abstract-PART` writes the LEF and one timing model a corner from a
part's routed layout. The LEF keeps the part's real shapes on the top routing
layer, so that the parent's power grid (`syn/pnr_parent_pdn.tcl`, the
platform grid with M7 stripes added) reaches the part's M6 power pins. A
parent (`ASL_PARTS_*` in `config.mk`) is synthesized without its parts' RTL,
so the parts' Liberty cells stand in for the modules, and it keeps the
block's port delays. A parent run stops at once when an abstract is missing,
and an abstract is not rebuilt when its part is laid out again. The models
carry one delay table an arc, taken inside the part at the slow corner, so
hold through a part is checked with a longer delay than the real one.

Port budgets between units make the unit runs add up to the block. A
signal between two units has one clock period less the uncertainty
(3,075 ps) from the sender's clock edge to the receiver's flop, and each
unit run sees only its own share. The sender's maximum output delay and the
receiver's maximum input delay add up to at least 3,075 ps plus 200 ps for
the route between the units, which no unit run sees. `make port-budget`
(`syn/port_budget.py`) elaborates the full build in Yosys with its
hierarchy kept, flattens each unit instance, classes every unit port as in
the table below, pairs each output with its receiving inputs through
`rtl/asl_top.v`, and writes each port's delays into `syn/port_budget.tcl`
(generated, committed), which `syn/constraints.sdc` applies in every unit
run.

The port classes and their delays are given in the table below.

| Connection | Sender output delay, max ps | Receiver input delay, max ps |
| --- | --- | --- |
| From an output driven straight by a flop | 2,675 | 600 |
| Logic into an input that reaches flop D pins only | 600 | 2,675 |
| Logic on both sides | listed split (`port_splits` in `syn/constraints.sdc`, with reasons) | listed split |
| To or from a block port | 800 | 800 |

For hold, a unit output must stay stable for 30 ps after the clock, which
a flop's clock-to-Q at BC (at least 34 ps) gives without a buffer, and its
receivers take those 30 ps as their minimum input delay. The receiver's run
then carries the clock uncertainty of the path, and the sender's run checks
only the 30 ps, which with the 50 ps uncertainty is a minimum output delay
of +20 ps. An earlier value of -30 ps made both runs add hold buffers for
the same uncertainty on one path, so that `asl_fbrx`, whose outputs are
almost all flops, ran out of hold buffers in clock tree synthesis. Block
ports keep 50 ps and -50 ps. A path from a unit input through gates to a
unit output must keep at least 300 ps inside the unit. The script stops
without writing the file when a logic-to-logic connection is not listed,
when a listed split has no such connection, when a split adds up to less
than 3,275 ps, or when a path through a unit has less than 300 ps. Parts
keep the block's delays or their `ASL_PORT_DELAY_*` values until their
parent has a run. The `asl_hash`, `asl_fbrx`, `asl_age`, `asl_lane`,
`asl_sel`, `asl_dre` and `asl_flt` rows were measured under these budgets.
The `asl_csr` row was measured with the earlier 800 ps delay on every unit
port, and the parts' rows at the block's delays or their own.

A unit with RAM macros can fix its macro placement in a file
(`ASL_MACROS_*` in `config.mk`). Every pin of the platform's stand-in RAMs
is on one edge, and the macro placer tends to turn that edge toward the die
boundary, which leaves the macro clock pins at the end of long unbuffered
clock wires. `syn/asl_chg_lane_macros.tcl` places the eight macros of
`asl_chg_lane` in two abutting columns of four on a die half again as tall
as it is wide, with every pin edge toward the cells between the columns. In
`asl_flt` a smaller die (40% utilization) was enough for hold repair after
clock tree synthesis to finish.

A unit whose hold repair after clock tree synthesis needs more buffers than
the flow allows (20% of the cells) repairs hold twice. The flow's own repair
runs at a lower margin (`ASL_HOLD_MARGIN_*` in `config.mk`), and
`syn/pnr_hold.tcl`, run by the flow after clock tree synthesis, repairs hold
again at the unit's margin with a higher buffer cap (`ASL_HOLD_REPAIR_*`)
and legalizes the placement. Hold is not repaired after detailed routing,
so the margin must cover the change from estimated to extracted parasitics
(about 5 ps in `asl_lane` and 12 ps in `asl_sel`). `asl_lane` is repaired to
1 ps and then 10 ps, and `asl_sel` to 5 ps and then 20 ps.

Each run goes through the flow's `finish` step, then `syn/pnr_corners.tcl`
reads the routed database with its extracted parasitics and writes the cell
count, area, routed and unrouted nets, setup and hold slack and TNS at the WC
and BC corners and vectorless power into `7_corners.rpt`.
`syn/pnr_table.py` turns those reports into the table below. It exits with
status 1 if a report, section or line cannot be read, and with status 2 if a
run has an unrouted net, a router DRC violation, a negative slack or a
negative TNS. Power uses the tool's default activity (0.1 toggles a cycle on
inputs). Run time and peak memory cover the flow's steps at two cores, on a
machine shared with other runs, so times are up to three times those of an
idle machine.

| Unit | Cells | Macros | Cell area um2 | Routed nets | Unrouted | DRC | WC setup slack ps | WC TNS ps | WC hold slack ps | BC setup slack ps | BC TNS ps | BC hold slack ps | Power WC mW | Run time | Peak GB | Result | Make target |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `asl_hash` | 13,024 | 0 | 2,062.7 | 13,549 | 0 | 0 | 248.5 | 0.0 | 44.9 | 328.3 | 0.0 | 3.9 | 4.00 | 0:18 | 4.6 | met | `make pnr-hash` |
| `asl_fbrx` | 849 | 0 | 103.6 | 968 | 0 | 0 | 253.5 | 0.0 | 33.1 | 334.3 | 0.0 | 12.4 | 0.10 | 0:02 | 1.2 | met | `make pnr-fbrx` |
| `asl_age` | 1,631 | 0 | 201.1 | 1,675 | 0 | 0 | 63.2 | 0.0 | 41.3 | 303.7 | 0.0 | 4.3 | 0.26 | 0:03 | 1.3 | met | `make pnr-age` |
| `asl_lane` | 7,858 | 0 | 1,057.5 | 8,417 | 0 | 0 | 67.6 | 0.0 | 32.2 | 284.2 | 0.0 | 4.7 | 1.22 | 0:13 | 2.5 | met | `make pnr-lane` |
| `asl_sel` | 13,482 | 0 | 1,450.0 | 14,294 | 0 | 0 | 179.1 | 0.0 | 62.0 | 333.0 | 0.0 | 5.9 | 1.64 | 0:29 | 4.1 | met | `make pnr-sel` |
| `asl_csr` | 16,473 | 0 | 2,015.3 | 16,876 | 0 | 0 | 1094.8 | 0.0 | 36.5 | 1706.2 | 0.0 | 3.9 | 1.65 | 2:01 | 5.2 | met | `make pnr-csr` |
| `asl_dre` | 22,113 | 0 | 3,043.7 | 22,440 | 0 | 0 | 689.5 | 0.0 | 63.9 | 1123.7 | 0.0 | 6.3 | 1.93 | 1:08 | 8.7 | met | `make pnr-dre` |
| `asl_flt` | 25,910 | 8 | 30,501.0 | 26,200 | 0 | 0 | 41.7 | 0.0 | 23.6 | 224.0 | 0.0 | -1.2 | 10.29 | 1:15 | 17.7 | not met: hold -1.154 ps at BC | `make pnr-flt` |
| `asl_fbtx_pick` | 6,669 | 0 | 719.5 | 6,744 | 0 | 0 | 513.9 | 0.0 | 99.7 | 1653.9 | 0.0 | 21.1 | 0.40 | 0:23 | 2.3 | met | `make pnr-fbtx_pick` |
| `asl_ctb_queue` | 1,066 | 0 | 139.3 | 1,141 | 0 | 0 | 618.7 | 0.0 | 23.6 | 1089.4 | 0.0 | 9.0 | 0.24 | 0:22 | 1.2 | met | `make pnr-ctb_queue` |
| `asl_ctb_tol_queue` | 994 | 0 | 126.9 | 1,053 | 0 | 0 | 758.8 | 0.0 | 25.2 | 1150.6 | 0.0 | 9.0 | 0.23 | 0:34 | 1.3 | met | `make pnr-ctb_tol_queue` |
| `asl_ctb_decode` | 4,799 | 0 | 512.6 | 5,315 | 0 | 0 | 671.8 | 0.0 | 67.3 | 1104.1 | 0.0 | 4.2 | 0.26 | 0:04 | 1.3 | met | `make pnr-ctb_decode` |
| `asl_ctb_arrival` | 10,692 | 0 | 1,333.4 | 10,767 | 0 | 0 | 921.4 | 0.0 | 43.1 | 1274.1 | 0.0 | 7.4 | 0.75 | 0:25 | 3.8 | met | `make pnr-ctb_arrival` |
| `asl_ctb_tol_arrival` | 9,089 | 0 | 1,155.2 | 9,153 | 0 | 0 | 1042.7 | 0.0 | 68.7 | 1263.1 | 0.0 | 4.7 | 0.46 | 0:21 | 3.4 | met | `make pnr-ctb_tol_arrival` |
| `asl_ctb_scrub_bank` | 4,874 | 0 | 516.7 | 5,991 | 0 | 0 | 1127.6 | 0.0 | 34.4 | 1307.3 | 0.0 | 5.4 | 0.68 | 0:08 | 2.1 | met | `make pnr-ctb_scrub_bank` |

The `asl_hash` row was measured under the unit port budgets. The `asl_ctb_queue` and
`asl_ctb_tol_queue` rows are the merge queues alone, which were the parts
before the arrival bank module took them in. The `asl_ctb_arrival` and
`asl_ctb_tol_arrival` rows are the arrival bank parts with those queues
inside. Like every part, they take the block's 800 ps port delays, referred
to a register clock pin, because `syn/port_budget.tcl` holds no part ports
until the parent has a run. `asl_ctb_decode` was laid out again with its
renamed epoch input and gave the same figures; it has no register, so it is
timed against a virtual clock at the block's delays. The
`asl_fbtx_pick` run takes 400 ps input and 100 ps output delays (its first
run, at the block's 800 ps, missed setup by 215 ps on a 31-level path from
`pick_ptr` to `pick_end` that starts and ends at flops of `asl_fbtx`).

### Gate level

`make gate-xstart` simulates synthesized netlists in Icarus from unknown
state and checks that every control output (`dec_valid`, `pick_ready`,
`rsp_valid`, PREADY, PSLVERR, `irq`) is low in reset and in the two cycles
after, and known in every cycle. The block run then reads ID, STATUS and
IRQ_STATUS, sends 16 cycles of descriptors on every lane and counts the
decisions. The register unit `asl_csr` is checked the same way on its own
synthesis netlist (`make gate-xstart-csr`), or on its routed netlist
(`make gate-xstart-csr-final PNR_WORK=...`). The standard cells use the ASAP7 platform's Verilog models in the
flow installation. The platform's RAM models do not match the macros'
Liberty views, so `dv/gate/asl_gate_macros.v` models the three macros as the
RAM wrappers' RTL models behave. The block netlist is taken from
`GATE_NETLIST`, by default the output of `make synth`.

`make gate-block` runs one top-level test on the block netlist in Icarus.
The reference model, run on its own, writes the stimulus and the expected
outputs. `dv/gate/gate_block_stim.cpp` steps the model through reset, the
init sweep and the traffic below, and writes three files into
`build/gate/block`: the value of every input port in every cycle, the
outputs that the model predicts in that cycle with a care bit for each, and
the number of rows, checked decisions, pick responses and reads.
`dv/gate/gate_block.v` reads them with `$readmemh`, drives the netlist from
unknown state (no initial values in the netlist or the RAM models) and
compares every output under its care bits in every cycle. It passes only
with no mismatch and with exactly the recorded numbers of checked
decisions, responses and reads. A missing, short or unknown file, or one
without its end row, fails before the first cycle. `make gate-block-rtl`
runs the same files on the RTL in Icarus with the behavioural RAM models.

The outputs are checked as given in the table below.

| Output | Checked |
| --- | --- |
| `dec_valid`, `rsp_valid`, `pick_ready`, PREADY, `irq` | low in every reset cycle and in the two cycles after reset |
| `dec_valid`, `rsp_valid`, `pick_ready` | every cycle from cycle 0 |
| `dec_uplink`, `dec_kind` | every cycle with a decision |
| `rsp_shim` | every response, under the model's mask |
| PREADY | high in the access cycle of every transfer without wait state, low in the first access cycle of a WIN_DATA transfer |
| PRDATA, PSLVERR | on every read under the model's mask, PSLVERR on every transfer |
| `irq` | every cycle from cycle 0 except the 5 cycles after a change of IRQ_STATUS & IRQ_ENABLE and the 48 cycles after a COMMIT write (4,397 of 4,567 cycles) |

A WIN_DATA write waits for the shadow table, and the specification gives no
upper bound, so the stimulus holds its access phase for up to 8 cycles and
fails when no PREADY comes in those 8 cycles. The model does not predict
FLT_WRITES, SWEEP_OVR and SCRUB_OVR, so those reads check PSLVERR only,
and the other 49 reads are compared bit for bit under the model's mask.

The stimulus is generated at build time from a fixed seed (`make
gate-block-stim` prints its figures). It runs 4,577 cycles (8 in reset, 2
after release, 4,567 from cycle 0) with 6,968 decisions (keep 4,332,
congestion 1,062, hash 1,059, remap 15, no path 500),
1,859 starts, 130 collisions and 797 inherited installs, 1,945 tile requests
of which 548 get no tile and 31 of those are refused by the tile
reservation, 3 commits (two during the init, one under traffic), 8,987
transmit events, 3,419 fabric arrivals (100 with a bad version), 844 pick
responses (704 changed, 140 refresh) with 139 lane cycles held by
`pick_ready`, and 214 APB transfers. Traffic runs on all four lanes over
groups 1 and 2 and the uncommitted group 3 from cycle 1,990, so that the
last descriptors of the init are untracked. The test takes uplink 3 down
through `uplink_up` and uplink 12 through ADMIN_DOWN, and turns
CTRL.CONG_EN off for 250 cycles so that new flows on a down slot member
remap. It then sends four bursts of 60 cycles in which every lane carries a
new flow to a leaf of one from-leaf bank (bank 5, bank 2, then both again
with 15% of the leaves in other banks), so that both tiles read that bank
until the reservation refuses tile 1. Of the 33 reserved cycles, 31 refuse
a request and 2 grant tile 1 on another bank. At the end the test reads
STATUS, IRQ_STATUS, COMMIT_STAT, GROUP_VALID0 and every counter from 0x100
to TILE_RSV (0x188). The writer fails when the stimulus lacks any of these
cases, when the longest run of cycles in which both tiles read one bank is
not exactly 5, and unless TILE_OVF and TILE_RSV are read with non-zero
values compared bit for bit that equal the refused and reserved requests in
the model's traces.

The block netlist is too large for a Verilator build here, so the top-level
test runs on the layout netlists of the units instead. `make gate-smoke-UNIT`
swaps the `6_final.v` that `make pnr-UNIT` leaves under `PNR_WORK` into the
full build at every instance of that unit, keeps the other units in RTL, and
runs the top-level smoke test with the reference model checking every
decision. `make gate-smoke` runs every unit that has a netlist and lists the
rest. Verilator does not take the UDP tables of the platform's models, so
`dv/gate/liberty_models.py` writes cell models from the Liberty functions at
build time. `dv/gate/gate_swap.py` declares the unit's parameters on the
netlist at the values of its run, so an instance with other values stops the
build, and it leaves out the bound checkers of the swapped module only (for
`asl_sel` and `asl_chg_lane` the checkers of their submodules go too, so at
gate level only the model compare checks them). Verilator starts every flop
at a random value rather than unknown, so unknown-state faults in a swapped
unit are caught only by the Icarus reset checks. The
to-leaf banks set VALUE_W to 3, so an `asl_ctb_arrival` netlist replaces
the eight from-leaf banks only. The `asl_ctb_queue` row below was run on the
earlier queue part, which now sits inside the arrival bank, where the swap
no longer reaches it, so that target is gone. The smoke test sends no fabric
arrivals, so `make gate-random-UNIT` runs the random test on the same build.
The generated C++ is compiled at -O1, because at Verilator's default -Os the
block's largest class files had not compiled after 20 minutes.
`make gate-smoke-block` builds the whole block netlist in Verilator and has
not been run.

The results are given in the table below (smoke seed 11 with 12,000
decisions, random seed 23).

| Unit | Instances swapped | Layout cells | Smoke test | Make target |
| --- | --- | --- | --- | --- |
| `asl_hash` | 1 | 13,363 | pass | `make gate-smoke-hash` |
| `asl_fbrx` | 1 | 884 | pass | `make gate-smoke-fbrx` |
| `asl_age` | 1 | 1,613 | pass | `make gate-smoke-age` |
| `asl_lane` | 4 | 7,862 | pass, random test pass | `make gate-smoke-lane gate-random-lane` |
| `asl_fbtx_pick` | 4 | 6,220 | pass | `make gate-smoke-fbtx_pick` |
| `asl_ctb_queue` | 64 | 1,066 | pass | `make gate-smoke-ctb_queue` |
| `asl_sel` | 1 | 13,482 | pass, random test pass | `make gate-smoke-sel gate-random-sel` |
| `asl_csr` | 1 | 16,473 | pass, random test pass | `make gate-smoke-csr gate-random-csr` |
| `asl_dre` | 1 | 22,113 | pass, random test pass | `make gate-smoke-dre gate-random-dre` |
| `asl_flt` | 4 | 25,924 (8 macros) | pass, random test pass | `make gate-smoke-flt gate-random-flt` |
| `asl_ctb_scrub_bank` | 8 | 4,874 | pass, random test pass | `make gate-smoke-ctb_scrub_bank gate-random-ctb_scrub_bank` |

On the RTL before the tile-request change, the netlists of that RTL's
`asl_lane`, `asl_ctb_queue` and `asl_ctb_decode` also passed the smoke test,
and those three and the first four above passed the random test (`make
gate-random-UNIT`). Of the current layout netlists, the random test has
been run on `asl_lane`, `asl_sel`, `asl_csr`, `asl_dre`, `asl_flt` and
`asl_ctb_scrub_bank` only. `asl_chg_lane`, which has no routed layout, was run on its
synthesis netlist (4 instances, 14,424 cells and eight macros, copied as
`6_final.v` into a scratch folder given as `PNR_WORK`) and passed the smoke
test and the random test, which checks the synthesized logic and the macro
models, not a layout. The routed
`asl_csr` netlist also passes the Icarus reset check (`make gate-xstart-csr-final
PNR_WORK=...`).

### Power

`make power` runs the T3 test on the RTL at 10% and 100% load and prints the
OpenSTA power of the block netlist (`NETLIST`, by default the output of `make
synth`) for both loads side by side. Load is the share of lane cycles that
carry a descriptor (`+load=10`), and transmit events and feedback arrivals
come in those cycles only. A SAIF trace covers the counted span of 29,992
cycles after init and warm-up, sampled once a cycle. Synthesis renames the
register output nets but keeps each register bit's name in its flop instance,
so `syn/power_map.py` writes the activity of each bit onto its flop's output
pin, that of each RAM wrapper's ports onto its macro's pins, and that of the
block's ports onto the top-level ports. OpenSTA reads the result with
`read_saif` at the typical corner and propagates activity from those pins
through the logic between them. The clock is ideal and the netlist is
unplaced, so switching power counts pin capacitance only.

The figures below were measured on the netlist of `make synth` of this
release's RTL before its last three changes (564,801 cells; the three are
listed under the timing known issue), with the activity of that RTL.

| T3, OpenSTA TT corner, unplaced | 10% load | 100% load | Make target |
| --- | --- | --- | --- |
| Total mW (internal / switching / leakage) | 461 (423 / 2.39 / 35.1) | 490 (442 / 12.4 / 35.1) | `make power` |
| Sequential / combinational / clock mW | 14.4 / 5.20 / 0.0196 | 18.8 / 29.7 / 0.0339 | `make power` |
| 272 RAM macros mW (internal / switching / leakage) | 441 (406 / 0 / 35.1) | 441 (406 / 0 / 35.1) | `make power` |
| Register bits with activity from the RTL | 40,924 of 43,257 (94.6%) | same | `make power` |
| Pins annotated (flop outputs, 1,258 ports, 65,392 macro pins) | 107,574 of 2,132,824 (5.0%), the rest propagated | same | `make power` |
| T3 row reads / flowlet writes per packet, selector use | 0.0500 / 0.9936 / 1.00% | 0.0500 / 0.2386 / 10.00% | `make test-top_t3_load10_full`, `make test-top_t3_full` |

The 2,333 register bits without RTL activity take the activity that OpenSTA
propagates to them. On the earlier netlist they were the `asl_fbtx` tables
(two-dimensional and flattened arrays that the mapper does not follow, idle
in T3, which sends no pick requests), 128 sweeper state bits that synthesis
re-encoded and three bits of `chg_win_state_q`. On this netlist the count is
the same and the first bits listed are the sweeper state bits, but the two
sets have not been compared bit by bit.

## Measured results

The figures below were measured by the make target named in each row. Each
top-level figure comes from one fixed seed.

| Target | Requirement | Measured | Make target |
| --- | --- | --- | --- |
| T1 decisions per cycle, every packet a new flow | 4 | 4.000 | `make test-top_t1_full` |
| Latency | exactly 16 cycles | 16 on every decision of every test | `make test` |
| T2 max/mean normalized uplink utilization, one link at 40%, 70% load | at most 1.15 | 1.112 (hash-only build 2.551) | `make test-top_t2_full test-top_t2_hash_only` |
| T3 row reads per packet at 95% continuation | at most 0.08 | 0.050 | `make test-top_t3_full` |
| T3 flowlet writes per packet | at most 0.25 | 0.239 (0.99 at 10% load, see known issues) | `make test-top_t3_full` |
| T3 selector use | at most 10% of cycles | 10.00% (continuation 0.9500, 1.000 tile cycles a start) | `make test-top_t3_full` |
| T4 failover | at most 8 cycles | 8 (status), 8 (ADMIN_DOWN) | `make test-top_commit_traffic_full` |
| Incast on one from-leaf bank, AGE_PERIOD 2 | SCRUB_OVR zero, every decision and counter as the reference model | met, tile 1 refused once in 6.01 cycles, for one leaf and for two leaves of one bank | `make test-top_incast_full test-top_incast_pair_full` |
| Commit busy time at line rate, two groups alternating in one member macro | at most N+8 cycles, N = 15 at 200 Gb/s a lane (section 6.2) | last busy read at C+21, first free cycle at most C+14, over 48 commits | `make test-top_commit_line_rate_full` |
| Line and branch coverage of `rtl/` | 90% | 100% of 1,647 lines and 587 of 588 branches (99.8%), 6 exclusions with reasons; the branch left is the else of a loop bound in `asl_ctb_queue.v` that four lanes and a four-entry queue never reach, not excluded | `make coverage` |
| Mutant table | 30 faults killed, at most 2 waived | 43 rows: 41 killed, 2 waived with reasons (one row left the table earlier because its line is gone) | `make mutants` |
| k-th live select and remap modulo at 4 paths | proved | proved by k-induction (unbounded) | `make formal-chg_select` |
| Flowlet store forwarding through the write buffer, 16 entries | proved | proved by k-induction (unbounded), with the assumptions listed in `dv/formal/flt/flt.sby` | `make formal-flt` |
| A to-leaf change is cleared only by a pick that reports its metric or a later one | proved | bounded, 12 cycles from reset, at 1 bank of 2 rows by 16 tags, with the assumptions listed in `dv/formal/pick/pick.sby` | `make formal-pick` |
| Layout of the units and parts in the layout table, WC and BC corners | every net routed, no DRC violation, no negative setup or hold slack at 320 MHz | 15 runs routed with 0 unrouted nets and 0 DRC; 14 met, worst setup slack 41.7 ps (`asl_flt`, WC), worst hold slack of the met runs 3.9 ps (`asl_hash` and `asl_csr`, BC); `asl_flt` misses hold at BC by 1.154 ps on one endpoint; `asl_chg_lane` and the parents' own logic not routed (see known issues) | `make pnr-UNIT` |
| Reset from unknown state, gate level | control outputs low in reset and known in every cycle | met on the block netlist of the RTL before this release (532,231 cells, 2,275 cycles, 64 decisions, 12 minutes and 5.9 GB in Icarus) and on the `asl_csr` synthesis (12,788 cells) and routed (16,473 cells) netlists | `make gate-xstart-top`, `make gate-xstart-csr`, `make gate-xstart-csr-final` |
| Block netlist top-level test, gate level | the synthesized netlist passes one top-level test | passed on the `make synth` netlist of this release's RTL before its last three changes (564,801 cells): 4,577 cycles, 6,968 decisions, 844 pick responses and 49 register reads (TILE_RSV and TILE_OVF among them, 31 reservation refusals) compared with the reference model in every cycle, 0 mismatches, Icarus build 80 s at 6.4 GB and run 14.8 minutes at 2.3 GB; also passed on the netlist of the RTL before the pick port's row select change (573,128 cells); earlier, on the netlist of the RTL before the tile reservation (532,231 cells), a copy with a tie-low cell on one decision bit (a deliberate test fault) failed at cycle 2,006 | `make gate-block` |
| Top-level smoke test on layout netlists | reference model checks every decision | passed with the netlists of `asl_hash`, `asl_fbrx`, `asl_age`, `asl_lane` (4 instances), `asl_fbtx_pick` (4 instances), `asl_ctb_queue` (64 instances), `asl_sel` and `asl_csr` swapped in, 12,000 decisions each | `make gate-smoke-UNIT` |
| T3 power, OpenSTA TT corner, unplaced netlist | printed at 10% and 100% load | 461 mW and 490 mW, of which 441 mW RAM macros | `make power` |
| Synthesis, full build, slow corner | timing met at 320 MHz | 564,801 cells, 345,484 um2 (this release's RTL before its last three changes); unplaced estimate WNS -238 ps, on unbuffered fan-out that `repair_design` buffers (see the placed row) | `make synth` |
| Placed timing, full build, slow corner | timing met at 320 MHz | not met. Netlist of this release's RTL before its last three changes (564,801 cells), after `repair_design` (73,747 buffers): WNS -311.7 ps, TNS -994.4 ps, 4 failing endpoints, all in the loop from the flowlet unit of lane 2 through its lane and back, on about 1 ns of repeaters between the two units (see known issues). Earlier runs: 573,128 cells, WNS -162.8 ps over 20 endpoints; 587,785 cells, WNS -174.7 ps over 6; 532,231 cells, WNS -825.2 ps over 815 | `make timing-quick` |

In the T2 run the fabric model spreads 64 uplinks over eight spines with
marking queues, and 48 remote leaves return feedback pairs in the shim of
their reverse traffic. Each forward packet carries the block's own pick
response as its shim, and a remote leaf sends its reverse traffic on the
uplink that the block's feedback pairs show least congested. The flow mix is
bounded Pareto (alpha 1.2, 2 KB to 4 MB) with Poisson arrivals.

## Known issues

- Timing at 320 MHz is not met. `make timing-quick` (stock floorplan,
  coarse global placement with the macros movable, then the flow's
  `repair_design`, slow corner) has been run four times:

  | Netlist | Cells | Buffers added | WNS ps | TNS ps | Failing endpoints |
  | --- | --- | --- | --- | --- | --- |
  | RTL before the changes listed below | 532,231 | 71,135 | -825.2 | -203,800 | 815 |
  | with those changes | 587,785 | 73,695 | -174.7 | -432.6 | 6 |
  | with the one-hot read bank of the from-leaf tiles and the clear parity in the pick port | 573,128 | 74,540 | -162.8 | -1,579.0 | 20 |
  | with the one-hot row select of the pick port (this release before its last three changes) | 564,801 | 73,747 | -311.7 | -994.4 | 4 |

  The families of the first run were the APB counter clear (595 endpoints,
  -825 ps), the flowlet unit's s15 forward select through the lane class
  into the s16 write registers (117, -583 ps) and into the lane's events
  (7, -117 ps), the from-leaf read bank of s10 into the parity count and
  the tile merge registers (35, -402 ps), and the `asl_fbtx` tag of s4 into
  the to-leaf clear writes (61, -191 ps). The RTL changes since, each in
  the design review table, are:
  - the counter clear is decoded in the APB setup cycle and held in ten
    flop copies, each driving at most 128 flops (9 to 5 levels from the
    APB inputs, largest net 1,224 to 128 loads);
  - the lane makes its freshness, tag and timestamp compares a cycle early,
    in t+7 for the request and in t+14 for the class, against look-ahead
    views of the flowlet store, and tests freshness against a window low
    end and wrap flag formed over t+1 and t+2. The class into the s16
    registers and the decision takes at most 21 levels (37 before), the
    t+8 class 19 levels in t+7 and 14 in t+8 (27), and the deepest lane
    stage 20 (35). The lookup valid leaves the lane from flops of its own
    with 4 gate loads (102);
  - the write buffer's drain choice uses log-depth find-first and priority
    trees (proved equal to the previous logic with a Yosys equivalence
    check), which takes the deepest flowlet stage, from the write register
    and buffer compares into the sweeper state, from 39 to 32 levels;
  - the init clear no longer enters the merge logic of the write queues
    (27 to 3 levels to any flop), queue drops are registered before the OR
    over the columns, and the drop and count of a queue come from the
    registered occupancy (arrivals to drop registers 27 to 21 levels, to
    queue counts 28 to 24). CTB_DROP and TL_DROP still meet the four-cycle
    read rule with no cycle to spare;
  - `asl_fbrx` registers the version check and feedback valid bit with the
    arrival, so every output leaves a flop, and the pick entry choice of
    `asl_fbtx` forms its sums for every count before the count selects one
    (55 to 43 levels);
  - the from-leaf tile rows take their row from the eight banks with a
    one-hot copy of the read bank per column (the second run's families,
    read bank into the parity count at -174.7 ps and into the tile merge
    registers at -39.8 ps, are gone);
  - the pick port forms the parity of a cleared to-leaf entry beside its
    metric, so the table's write data carries no parity tree (the tag into
    the to-leaf write data, -60.3 ps, is gone);
  - each lane of the pick port takes its to-leaf row with a one-hot copy of
    the read bank per 64-bit word (the third run's family, that select into
    the changed set and parity registers of `asl_fbtx`, -162.8 ps over 16
    endpoints, is gone, and the pick clear into the to-leaf queues, -3.2 ps
    over 4 endpoints in the third run, has 125.1 ps of slack in the
    fourth).
  The fourth run's only family is the loop of one lane with its flowlet
  unit: from `flt_fwd_s15` of lane 2 through the look-ahead entry view into
  the lane's class logic and back into `flt_ahead8_sel`, `flt_ahead15_sel`,
  `flt_fwd_s15` and `flt_wr_v_s16` (4 endpoints, -311.7 ps). About 1 ns of
  that path is single-fan-out repeaters between the two units, because the
  coarse placement put that lane's flowlet unit far from its lane. In the
  third run, whose flowlet unit differs only by the shared find-first
  module and the drain tree that carries the bank (proved equal with a
  Yosys equivalence check), no lane or flowlet endpoint came within 150 ps
  of failing. A floorplan that keeps each lane
  beside its flowlet unit, or a stage between them, is not done. The three
  changes after the fourth run's netlist are the `asl_age` window compare
  (proved equal with a Yosys equivalence check), the removal of the reset
  from the pick port's one-hot copies, as on the leaf registers they copy,
  and the pick port's read pointer taken through the first word's copy
  instead of a copy of its own. Two later changes move logic between
  modules without changing it: the one-hot AND-OR selects of `asl_ctb` and
  `asl_fbtx` use one shared module (`asl_fbtx` proved equal as a whole, the
  `asl_ctb` tile row select in a wrapper, by Yosys equivalence checks), and
  the scrub engine of each bank is a module of its own (proved equal). None
  of these five changes has been through synthesis.
  `make timing` (macro placement and full global placement) has not been
  run.
- Layout is not complete. The units and parts in the layout table are
  routed, and all but `asl_flt` met. The `asl_csr` row and the parts' rows
  were measured without the unit port budgets (`asl_csr` under the earlier
  800 ps delays, the parts at the block's delays or their own), and the
  parts take no budgets until their parent has a run. The others, with what
  was tried:
  - `asl_flt` (eight macros, 40% utilization) is routed with no DRC
    violation and meets setup at both corners, but misses hold at BC by
    1.154 ps on one endpoint, the block input `lane_wr_entry_s15[14]`
    through an input buffer into `flt_wr_data_s16[14]`
    (`make pnr-flt`, six cores, 1 h 15 min, 17.7 GB). Detailed routing went
    from 9,027 violations after its first pass to none after its fifth.
    Hold is repaired after clock tree synthesis (1,551 buffers) and after
    global routing, not after detailed routing. `make pnr-eco-flt` repairs
    hold on the routed database (`syn/pnr_hold_eco.tcl`, two hold buffers
    for this endpoint), but its incremental detailed routing still works
    over the whole die: it was stopped at 14.4 GB beside other runs and ran
    out of a 6 GB limit at one thread, so no repaired layout was written.
    It needs about as much free memory as the full route. Earlier runs at
    25% missed hold after clock tree synthesis by 143 ps at the buffer cap,
    and at 50% the power grid could not fill a 1 um channel (PDN-0179).
  - `asl_chg_lane` (eight macros): with the macro placer's own placement,
    hold repair reached its buffer cap at -130 ps on the macro write-data
    pins, because the macro clock pins faced the die edge and the macro
    clock arrived up to about 200 ps after the registers' at BC. With the
    macros turned toward the core in the placer's locations, most pin edges
    faced 4 um channels without placement rows, and detailed placement
    found no legal site for three hold buffers (DPL-0036). In the current
    file (two abutting columns of four, pins toward the core) placement is
    clean. Clock tree synthesis builds the macro clock as its own tree, and
    the macros hold their inputs 50 ps after the clock, so after clock tree
    synthesis the macro inputs missed hold by up to 130 ps, and the flow's
    repair stopped at its buffer cap at -102 ps. Building the macro pins
    into the register tree, or clustering them one to a buffer, did worse or
    left the macro latency unchanged. `syn/asl_chg_lane_cts.tcl`, run by the
    flow after clock tree synthesis, now puts clock buffers in front of the
    register tree's root until every macro input meets hold, and runs the
    flow's repair after them. With nine buffers the register clock pins
    moved from 435 to 579 ps to 718 to 861 ps at WC, against 419 to 500 ps
    at the macros, and repair met hold with 2,717 buffers, well under its
    cap. The file now stops the chain at 0 ps instead of 10 ps, which on
    the same placement took eight buffers and 2,386 hold buffers. That run finished global routing without overflow (23,607 nets, WC
    setup slack 459.5 ps on global-route parasitics), but detailed routing
    ran out of memory twice: at two cores it reached 8.4 GB a tenth of the
    way into its first pass and was stopped at 15 GB beside other runs, and
    at four cores, resumed from that global route beside the test runs, its
    first pass ended with 5,398 violations and the kernel stopped it at
    19.7 GB early in the second. The unit has not been routed
    (`make pnr-chg_lane`), and it is not tried again the same way: it needs
    a machine with more free memory than this one, or a smaller part. About 1,200 endpoints led by
    `chg_slot_s9` miss hold by up to 102 ps before repair whatever the
    number of delay buffers, and repair fixes them. Their cause has not
    been found.
  - `asl_ctb_scrub` (29,127 cells, 9,624 ports) could not be laid out as
    one part. On a 125 um die with its pins on M4 to M7 it finished global
    routing, but detailed routing was stopped twice for memory, once killed
    by the kernel at 9.6 GB 20% into its first pass. The engine of one bank
    is now a module of its own, `asl_ctb_scrub_bank`, with no change of
    behaviour or registers (a Yosys equivalence check of `asl_ctb_scrub`
    against the earlier module proved every output and register equal, and
    a planted fault failed it). That part (1,205 ports, 45 um die) is
    routed and met (`make pnr-ctb_scrub_bank`). The pass control left in
    `asl_ctb_scrub` (10 register bits) belongs to the logic of `asl_ctb`
    outside its parts, which has no layout run.
  - `asl_dre` is routed and met at 30% utilization with its cells
    spread to a placement density of 0.40 (`make pnr-dre`, four cores,
    1 h 08 min, 8.7 GB). Detailed routing went from 8,009 violations after
    its first pass and 1,313 after its second to none after its fifth. At 35% and the
    common density of 0.55, three detailed routes were stopped with 5,256
    to 8,798 violations left.
  - Parent runs: `make pnr-fbtx` (27,254 cells after synthesis, four of
    them the pick macros from `make pnr-abstract-fbtx_pick`) has not been
    routed. With the macro placer's placement at 45% utilization, three
    macros stood 3 um from the top edge in front of 986 of the unit's 4,829
    ports, and global routing ended in congestion (GRT-0116), most of it
    over the macros, where only M7 is open. With the four macros in a square
    at the die centre, pins outward (`syn/asl_fbtx_macros.tcl`, 40%), the
    congestion estimate of global placement fell from 1.24 to 1.14, but
    hold repair after clock tree synthesis stopped at its buffer cap with
    -268.9 ps left on a flop-to-flop path with no logic (`fbtx_metric_q`),
    so the clock tree is skewed around the macros. The same square with a
    12 um channel through its centre stopped at the cap at -41.8 ps. The
    next attempt must differ in kind, for example a clock tree built around
    the macros. `make pnr-ctb_tol` now starts at 30% utilization and has
    not been run since its stop in global placement at 45%. Its part
    `asl_ctb_tol_arrival` was stopped in detailed routing to leave memory
    for the `asl_flt` run, so it has no abstract from this release.
    `asl_ctb` and `asl_chg` have no parent run, so the port delays that
    parts take from `config.mk` are not yet checked against a parent.
  The run time of `asl_csr` counts its last detailed routing only. A first
  one was stopped after about 90 minutes and the step was run again from
  global routing. The run time of `asl_sel` counts synthesis to placement
  of its first run and the steps from clock tree synthesis of its last.
- The SDC's 50 ps clock uncertainty also applies to hold, so every
  back-to-back flop pair is about 10 ps short of hold at BC before repair,
  and `asl_lane` and `asl_sel` need more hold buffers than the flow's repair
  after clock tree synthesis may add. They take a second repair (see the
  layout section): `asl_lane` with 1,741 hold buffers and `asl_sel` with
  3,536. Hold is not repaired after detailed routing, so the routed BC hold
  slack is 4.7 ps in `asl_lane` (`make pnr-lane`) and 5.9 ps in `asl_sel`
  (`make pnr-sel`), and `asl_flt`, which has no second repair, misses by
  1.154 ps (see the layout known issue).
- The flowlet-store proof assumes no init clear, no write-buffer drop, a
  timestamp that moves by at most one quantum a cycle, a constant gap and no
  timestamp wrap, and runs at 16 entries. Those cases are covered by
  simulation only.
- The block netlist has been through one top-level test in Icarus
  (`make gate-block`, 4,577 cycles, with the tile reservation and TILE_RSV),
  not through the random or directed tests of `make test`, because its
  Verilator build takes hours here and the Icarus run takes about 15
  minutes for those cycles. The netlist it passed on predates the last three
  RTL changes (listed under the timing known issue).
- Mutant M31 was drawn on the clear branch of the counter staging registers
  in `asl_csr_stat.v`. That branch is gone (the clear now masks the load),
  and the row's old text now stands on the reset value of `csr_flt_wr_q`,
  where the row applies; `test-csr` still kills it. The load mask of the
  clear has no mutant of its own.
- In the T3 power figures the 272 RAM macros take 441 mW at both loads: the
  platform's stand-in Liberty views charge the clock pin's internal power in
  every cycle whatever the chip enable does, so the macros' enables do not show in the figure.
  2,333 register bits (mainly the `asl_fbtx` tables, idle in T3) take
  propagated activity rather than their own, and the mapping of vector bit
  offsets from the RTL trace onto the netlist has not been checked against a
  gate-level simulation. The mapper had numbered the words of an array with
  a nonzero low index (the flowlet unit's index registers) from zero, which
  put 448 flops on the wrong word's activity and left 224 without any. That
  is fixed, and the totals did not change at three digits.
- At 10% load the T3 workload writes 0.99 flowlet entries a packet
  (`make test-top_t3_load10_full`, model 0.993), against 0.24 at full rate,
  because the packets of a flow are then 40 cycles (125 ns) apart, more than
  the 64 ns quantum, so almost every packet moves its entry's timestamp to a
  new quantum. The T3 limits are met at full rate.
- In the T2 fabric the 40% uplink must be given the SPEED code at or below
  its capacity (200G). With the code rounded up to 400G the saturated link
  reads as lightly loaded and draws traffic: max/mean 17.2
  (`make test-top_t2_speed400_full`).
- The T3 selector figure sits at the 10% limit by construction: at exactly
  95% continuation four lanes start 0.2 flowlets a cycle, which fill two
  tiles 10% of the time.
- A lane that reads a different word of one member-table macro in every
  cycle holds a commit busy until it has a cycle without such a read. At
  line rate (200 Gb/s a lane, frames of at least 84 bytes on the wire) that
  happens at least once in 15 cycles, so a commit is busy for at most 23
  cycles (section 6.2 of the specification), and
  `make test-top_commit_line_rate_full` measured at most 22. Descriptors
  delivered faster than their frames' wire time are not covered.
- A from-leaf bank that both tiles read in every cycle gives up one tile 1
  grant in six cycles to the scrub (TILE_RSV, section 8.1 of the
  specification), measured by `make test-top_incast_full`.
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
- The reference model follows the write buffer of section 5.10 of the
  specification and predicts every drop, and `make test-top_wbuf_drop_full`
  (with `_hash_flowlet` and `_cong_full`) fills the buffers on purpose and
  compares WB_DROP and its interrupt exactly. The drain cycles show only in
  FLT_WRITES, which also counts the sweeper's writes and is not compared, so
  the drain order is checked only through later decisions and drops. The
  flowlet-store proof still assumes that no write is dropped.
- The reference model follows the sweeper of section 5.8 of the
  specification. It compares SWEEP_OVR and its interrupt bit exactly, and
  FLT_WRITES on every read within the four cycles of section 9.2, in every
  top-level test, and `make test-top_sweep_full` (with `_hash_flowlet`) makes
  the sweeper cancel, clear and overrun on purpose. No test makes an overrun
  fall in a restart cycle or makes the sweeper skip an expired entry with a
  parity error. The model has no scrub engine, so SCRUB_OVR is printed and not
  compared.
- The CTB_DROP and TL_DROP counters meet the four-cycle read rule of
  section 9.2 with no cycle to spare (`make test-top_bound_drops_full` reads
  them at exactly four cycles), so their path through `asl_csr` cannot take
  another register.
