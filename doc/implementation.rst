====================================
Asansol-LB implementation
====================================

1 Synthesis and placed timing
=============================

The block is implemented with the stock OpenROAD flow on the ASAP7 platform at
320 MHz. Every run takes ``syn/config.mk`` and ``syn/constraints.sdc``, which
set the clock, a 50 ps clock uncertainty and the port delays. Block timing is
reported at the slow corner, and the layout runs report the WC and BC
corners. Every report that gives setup and hold slack also gives recovery
and removal slack (section 1.3).

The block-level targets are listed in the table below. None of them is part
of ``make ci``.

=====================  ============================================================
Make target            Run
=====================  ============================================================
``make synth``         flow synthesis, then an unplaced slow-corner estimate of
                       setup, recovery and removal (``syn/sta_report.tcl``)
``make timing``        stock floorplan, macro and global placement, the flow's
                       ``repair_design``, then WNS, TNS, the worst slack of
                       each check (setup, hold, recovery, removal) and the 30
                       worst endpoints with placement parasitics
``make timing-quick``  as ``make timing``, after a coarse global placement with
                       the macros left movable, for when the stock placement
                       does not fit the run time
=====================  ============================================================

1.1 Results
-----------

The figures below were measured on the netlist of ``make synth`` of the
release 1.2 RTL at commit b2a2a9c, with the adaptive gap. The RTL of this
tree differs from it only in the skew window counter of ``asl_age``, which
now holds the tick count plus one so that SKEW_WINDOW reaches the window
step through a compare alone. The unit layout of ``asl_age`` (``make
pnr-age`` at commit 408e01b) had missed WC setup by 40.8 ps on the path
from SKEW_WINDOW through the subtract and compare to the window step
output. ``make formal-age_equiv`` proves the two
revisions equal on every output. Placed timing was measured with ``make timing-quick``, which met at the
first attempt. The netlists of the release 1.1 RTL, with the weighted groups
and without the adaptive gap, and of the release 1.0 RTL, without either,
are given beside it.
``make timing`` was run twice on the release 1.1 netlist and stopped both
times in the flow's macro placement (MPL-0040, the annealer found no valid
solution for a cluster of the 16 from-leaf macros and eight column queues of
bank 7), once with the flow's settings and once with clusters of at most
eight macros (``RTLMP_MAX_MACRO=8 RTLMP_MIN_MACRO=2``), so it gives no
figure, and it was not run again on the release 1.2 netlist.

The synthesis and placed-timing figures are given in the table below.

=====================================  ==============================  ==============================  ==============================  =======================
Figure                                 Release 1.2 netlist             Release 1.1 netlist             Release 1.0 netlist             Make target
=====================================  ==============================  ==============================  ==============================  =======================
Cells after synthesis                  664,552                         599,347                         562,539                         ``make synth``
RAM macros                             285                             272                             272                             ``make synth``
Cell area                              361,799 um2                     350,713 um2                     344,648 um2                     ``make synth``
Unplaced WNS, slow corner              -120.5 ps, on an unbuffered     -1,044.7 ps, on an unbuffered   -655.4 ps, on an unbuffered     ``make synth``
                                       fan-out of 396 loads            fan-out of 1,028 loads          fan-out of 902 loads
Buffers added by ``repair_design``     74,958                          70,895                          71,909                          ``make timing-quick``
Placed WNS, slow corner                58.5 ps                         53.7 ps                         80.8 ps                         ``make timing-quick``
Placed TNS, slow corner                0 ps                            0 ps                            0 ps                            ``make timing-quick``
Failing endpoints                      0                               0                               0                               ``make timing-quick``
=====================================  ==============================  ==============================  ==============================  =======================

On the release 1.2 netlist the unplaced estimate is led by a leaf register
of ``asl_fbrx`` (lane 3), which reaches the to-leaf merge queues of
``asl_ctb_tol`` before buffering. After placement the 36 endpoints under
150 ps are the to-leaf table's write data and merge queue entries, 35 of
them reached from the tag stage of ``asl_fbtx`` (58.5 ps worst) and one from
``asl_ctb`` itself. No endpoint of ``asl_skew``, ``asl_gap`` or ``asl_lane``
is under 150 ps, and the lane 1 flowlet-bank address path that missed on the
first weighted netlist (below) is not among them. On the release 1.1 netlist
the unplaced estimate was led by the epoch of ``asl_age``, which reaches every
from-leaf queue entry through one inverter before buffering, and the one
placed endpoint under 150 ps was the write entry register of lane 3
(``lane_wr_entry_s16``), inside ``asl_lane``. On the release 1.0 netlist the
worst endpoints were the to-leaf table macros of ``asl_ctb``, reached from the
tag stage of ``asl_fbtx``.

Three faults were closed in the RTL before these runs, each a path that
placement stretched across the die. The write of a lane's flowlet entry
crossed from the lane into ``asl_flt`` and back in one cycle (311.7 ps short
on the netlist before the change), and PADDR reached about 2,000 read-select
gates and every write enable of ``asl_csr`` in the cycle it arrived (786.9 ps
short, 686 endpoints). On the first netlist with the weighted groups (600,726
cells), the push valid of lane 1's write reached the address of its flowlet
bank 7 through the write buffer's drain select, and placement missed by
21.4 ps (TNS -140.9 ps, 12 endpoints). Rows W1, R1 and W2 of section 7 of the
design review give the changes.

1.2 Budget of the adaptive gap
------------------------------

The adaptive gap adds 13 RAM macros, eight 128 by 64 two-port register files
for the skew windows of ``asl_skew`` and five for the gap tables of
``asl_gap``, which is the plan's budget of up to 13. The result, pending bit,
shift, parity and response count of each leaf sit in the spare columns of the
to-leaf pointer words, so the pointer macros were not widened. The block
netlist of ``make synth`` has 285 macros against 272 before.

The plan put the cells at about 3% more than release 1.1. The block netlist
has 664,552 cells against 599,347, 10.9% more, so the budget is missed. The
cell counts of the new units and of the units that grew most are given in the
table below, from the hierarchy report of ``make synth`` (cells including
submodules, macros not counted).

==============================================  ================  ================  ==============
Unit or submodule                               Release 1.1       Release 1.2       Make target
==============================================  ================  ================  ==============
``asl_skew``                                    none              2,752             ``make synth``
``asl_gap_age`` (3,072 age flops, clear, four   none              26,573            ``make synth``
1,024-to-1 freshness reads)
``asl_gap_read``, four lanes                    none              11,652            ``make synth``
``asl_gap_info`` (SKEW_INFO)                    none              7,582             ``make synth``
``asl_gap`` alone, unit synthesis               none              44,866            ``make pnr-gap``
``asl_csr_skew``                                none              1,627             ``make synth``
``asl_csr_stat`` (nine more counters)           8,692             10,828            ``make synth``
``asl_lane``, four lanes                        22,723            26,293            ``make synth``
``asl_fbtx``                                    27,193            29,492            ``make synth``
``asl_age``                                     1,212             1,800             ``make synth``
Block                                           599,347           664,552           ``make synth``
==============================================  ================  ================  ==============

Most of the excess is the freshness state of ``asl_gap`` in flops. The plan
counted 2,048 to 3,072 age flops with four one-bit reads of 1,024 to 1, but
with their decrement at each window boundary, the clear and the read trees
they take 26,573 cells. Only this one design of the adaptive gap was
measured. Keeping the three age bits of eight leaves in one word of a further
register file, read by each lane with the gap table, would remove most of them
and has not been tried. The 64 from-leaf merge queues of
``asl_ctb``, whose source file did not change, came out at 1,297 cells each
against 1,141 (1,187 for the first), 9,938 cells more in all (``make synth``).
This is synthesis variation, not a change in the queue or in what the block
gives it. Each queue is kept as its own module with the same elaborated input
at both commits, and the queue of bank 3, column 5 of the two netlists was
proved equal by a Yosys equivalence check. The flow's synthesis steps, run
in Yosys on the queue alone, give the same 1,334-cell netlist from either
commit, and beside one other unit in the same run the same 1,440 cells
before ABC map to between 1,106 and 1,334. The equivalence check and these
synthesis runs were made by hand, and they have no make target and no kept
script. Over the 450 modules whose elaborated input did not change the net
growth is 3,397 cells (``make synth``), because others came out smaller
(``asl_flt_wbuf`` by 5,762 cells).

1.3 Reset release
-----------------

The chip's ``rst_n`` is asserted asynchronously and released through
``u_rst_sync`` (``asl_rst_sync``, two flops) in ``asl_top``. The
synchronizer output, ``rst_sync_n``, clears one reset stage for each unit
instance (``asl_rst_pipe``, one flop, named ``u_rst_pipe_<unit>``), and the
output of each stage is the ``rst_n`` of its unit alone. The full build has
19 stages (``asl_csr``, ``asl_age``, ``asl_hash``, ``asl_chg``, ``asl_fbtx``,
four lanes, four flowlet units and the six congestion units). Assertion
passes through every stage asynchronously, and the release reaches the units
one clock edge after it leaves the synchronizer, so it takes three edges in
all. Every stage is released in the same cycle, because all of them take
the same synchronizer output.

A stage placed beside its unit leaves the synchronizer net with one load a
unit, and the reset tree of each unit spans that unit rather than the
block. The stage module carries ``(* keep_hierarchy *)``, because synthesis
flattens small modules and then merges identical flops on the same input
into one. The release is timed like any other path launched by a flop of the
clock.

The timing exceptions on the reset are listed in the table below.

==========================================================  ============================================
Path                                                        Timing
==========================================================  ============================================
Chip ``rst_n`` to ``u_rst_sync``                            false path, because the pin is asynchronous
                                                            to the clock and is released only through
                                                            the synchronizer
``u_rst_sync`` to the reset stages                          recovery and removal
Reset stages to flop reset pins                             recovery and removal
Reset stages to clock-gate enables and ``pick_ready``       setup and hold
``rst_n`` of a unit, part or parent run                     input delays of the port budget (section 2.3)
==========================================================  ============================================

``syn/port_budget.py`` stops if the chip's ``rst_n`` reaches anything but
the synchronizer, since the false path would then hide a real path. It also
stops if the synchronizer drives anything but a reset stage, or a stage
anything but the ``rst_n`` of one unit. The reports set
``sta_recovery_removal_checks_enabled`` and stop when they find no recovery
or removal check or no stage, so a run with the checks off gives no figure.
``make timing-quick`` prints a table of the endpoint count, worst slack,
failing endpoints and TNS of each check, for the whole block, for the paths
from ``u_rst_sync`` and for the paths from the stages, the 20 worst recovery
and removal endpoints, and ends with the count of failing removal endpoints
beside that of the other checks. The synthesis estimate sees each stage's
net unbuffered, so its recovery and clock-gate enable figures show only what
the reset trees must make up, and it also prints the worst setup endpoint
whose worst path starts elsewhere, as the estimate of the data paths.

The first run with the release timed was ``make timing-quick`` on the
constraints and reports of commit 800d677, with the RTL of commit 7132328
(the release 1.2 RTL with the ``asl_age`` window counter of section 1.1),
before the reset stages, when ``rst_sync_n`` was the ``rst_n`` of every unit
and reached about 20,000 flops. Its figures at the slow corner, with
placement parasitics and an ideal clock, are given in the table below.

====================================  ===========  =======  ===========  =====================
Check                                 Worst slack  Failing  TNS          Make target
====================================  ===========  =======  ===========  =====================
Setup, every endpoint                 -416.3 ps    276      -39,347 ps   ``make timing-quick``
Setup, other endpoints                89.0 ps      0        0            ``make timing-quick``
Hold, before any hold repair          -0.3 ps      10       -1.2 ps      ``make timing-quick``
Recovery, 20,020 endpoints            -297.8 ps    1,021    -123,168 ps  ``make timing-quick``
Removal, 20,020 endpoints             184.1 ps     0        0            ``make timing-quick``
====================================  ===========  =======  ===========  =====================

Every failing setup and recovery endpoint is reached from ``u_rst_sync``,
and the other endpoints are those whose worst path starts elsewhere.
1,293 are in ``asl_sel`` (the tie-table flops of tile 1 and the enables of
their clock gates, -416.3 ps worst), and the other four are the
``pick_ready`` outputs (-248.7 ps). ``repair_design`` (74,595 buffers in
all) buffers the reset net, one inverter after the synchronizer driving
20,066 loads, as chains of up to about 60 buffers, so the release reaches
the tie tables of tile 1 3,394.6 ps after the clock edge. The reset release
did not meet timing at 320 MHz with that single net, and the reset stages
above replace it.

With the reset stages, ``make synth`` followed by ``make timing-quick`` ran
on the RTL, constraints and reports of commit 706d229. The netlist keeps 19
stage modules and has 666,061 cells, and ``repair_design`` inserted 76,555
buffers. Its figures at the slow corner, with placement parasitics and an
ideal clock, are given in the table below.

=======================================  ===========  =======  ===========  =====================
Check                                    Worst slack  Failing  TNS          Make target
=======================================  ===========  =======  ===========  =====================
Setup, every endpoint                    -67.0 ps     23       -818.4 ps    ``make timing-quick``
Setup, from the stages (592 endpoints)   760.3 ps     0        0            ``make timing-quick``
Hold, before any hold repair             -11.7 ps     16       -128.6 ps    ``make timing-quick``
Recovery, 20,041 endpoints               900.6 ps     0        0            ``make timing-quick``
Removal, 20,041 endpoints                62.1 ps      0        0            ``make timing-quick``
Recovery, the 19 stages                  2,220.3 ps   0        0            ``make timing-quick``
=======================================  ===========  =======  ===========  =====================

Every reset check is met. The worst recovery endpoints are again the
tie-table flops of tile 1 in ``asl_sel``, which the release now reaches
2,198.9 ps after the clock edge through an inverter and 22 buffers from
``u_rst_pipe_sel``. The 592 setup endpoints from the stages include the
clock-gate enables and the ``pick_ready`` outputs that failed before. The
worst removal endpoints are the ``csr_gap_lane`` flops of ``asl_csr``. The
23 failing setup endpoints are data paths, none reached from the reset: 11
from ``asl_lane`` into the flowlet RAM addresses of ``asl_flt`` (-67.0 ps,
from ``lane_wr_v_s16`` through seven wire buffers in the lane), 11 from
``csr_flush`` in ``asl_csr`` into the sweep engines of ``asl_flt`` (-25.0
ps) and one from ``asl_fbtx`` into ``asl_ctb`` (-9.3 ps). The RTL of these
units did not change, and in the run before the stages the paths from
``asl_lane`` into ``asl_flt`` passed by 121.6 ps. The loss is therefore put
down to the coarse placement of this run, whose unit positions were not
examined. The synthesis estimate of the same netlist (``make synth``) gives
-115.1 ps for the worst data path, from ``asl_fbrx`` into ``asl_ctb``.

2 Layout
========

2.1 Units, parts and parents
----------------------------

The block (about 600,000 cells) is too large for one layout run in the memory
of the build machines, so it is laid out one unit at a time. Every run takes
the same ``config.mk`` and SDC with ``ASL_UNIT`` naming the top, and keeps the
full widths and table depths of the unit.

A unit too large to route here whole is laid out in parts. Each part is a
submodule run as its own top, with the parameter values of its instances. The
logic of the unit outside its parts is then laid out in a parent run, in
which every part is a hard macro built from its routed layout by
``make pnr-abstract-PART``. A parent (``ASL_PARTS_*`` in ``config.mk``) is
synthesized without the RTL of its parts, so the Liberty cells of the parts
stand in for them. It keeps the block's port delays.

The split is given in the table below.

======================  ==================================================  ======================
Unit                    Laid out as                                         Parent run
======================  ==================================================  ======================
``asl_hash``            one run                                             not needed
``asl_fbrx``            one run                                             not needed
``asl_age``             one run                                             not needed
``asl_lane``            one run                                             not needed
``asl_sel``             one run                                             not needed
``asl_csr``             one run                                             not needed
``asl_dre``             one run                                             not needed
``asl_flt``             one instance with its eight macros                  not needed
``asl_fbtx``            part ``asl_fbtx_pick``                              ``make pnr-fbtx``
``asl_ctb``             parts ``asl_ctb_arrival`` (arrival decode, merge    none
                        queues and drop registers of one bank),
                        ``asl_ctb_decode`` and ``asl_ctb_scrub_bank``
                        (scrub engine of one bank)
``asl_ctb_tol``         part ``asl_ctb_tol_arrival`` (the arrival bank of   ``make pnr-ctb_tol``
                        the to-leaf table inside ``asl_ctb``, VALUE_W 3)
``asl_chg``             part ``asl_chg_lane``, itself a parent              none (``asl_chg_lane``:
                        (``make pnr-chg_lane``) of two parts                ``make pnr-chg_lane``)
                        ``asl_chg_bank`` (four member replica macros and
                        their read select)
======================  ==================================================  ======================

The pass control left in ``asl_ctb_scrub`` (10 register bits) belongs to the
logic of ``asl_ctb`` outside its parts. ``asl_ctb_scrub`` was split into its
bank engines because detailed routing of the whole module ran out of memory.
The split changed no behaviour or register (a Yosys equivalence check proved
every output and register equal, and a planted fault failed it).

``asl_chg_lane`` was split the same way into two ``asl_chg_bank`` parts,
because detailed routing of the whole lane ran out of memory twice. Each bank
holds four of the eight replica macros, their write steering and the select
of the word of the macro named by the low slot bits, and it has no register.
``make equiv-chg_lane`` proves the banked lane equal to the lane with its
eight replicas inline, with the RAM wrapper and the unchanged modulo and k-th
select modules as black boxes, and a copy with the bank select inverted
fails the same check. Both lanes are read from the revisions before the
weighted remap (the banked lane of 39e0cb8, the inline lane of d856c1a),
because the remap changed the lane after the split.

The abstract of a part holds its LEF and one timing model a corner. The LEF
keeps the part's real shapes on the top routing layer, so that the parent's
power grid (``syn/pnr_parent_pdn.tcl``, the platform grid with M7 stripes
added) reaches the M6 power pins of the part. A parent run stops at once when
an abstract is missing, and an abstract is not rebuilt when its part is laid
out again. The models carry one delay table an arc, taken inside the part at
the slow corner, so hold through a part is checked with a longer delay than
the real one.

The layout targets are listed in the table below.

===============================  ============================================================
Make target                      Run
===============================  ============================================================
``make pnr-UNIT``                one unit or part (``make pnr-hash``), through the flow's
                                 ``finish`` step and ``syn/pnr_corners.tcl``
``make pnr-abstract-PART``       LEF and WC and BC models of a routed part
``make pnr-fbtx``                parent run, ``asl_fbtx`` with its parts as macros
``make pnr-ctb_tol``             parent run, ``asl_ctb_tol`` with its parts as macros
``make pnr-chg_lane``            parent run, ``asl_chg_lane`` with its banks as macros
``make pnr-eco-UNIT``            hold repair on a routed unit (section 2.5)
``make pnr``                     every unit and part, then the abstracts and parents
``make port-budget``             unit port delays into ``syn/port_budget.tcl``
``make part-budget-PART``        part port delays from its routed parent (section 2.3)
===============================  ============================================================

2.2 Port delays
---------------

Every unit has the block's ``clk`` and ``rst_n``, so the block's clock,
uncertainty and port delays apply, and ``rst_n`` is timed as a data input
with the reset budget of section 2.3. In a unit run the port delays are referred
to one of the unit's register clock pins, because the ports face flops of
sibling units on the same clock tree. Referred to the ideal clock, every input
that goes straight to a flop would miss hold by the whole insertion delay. A
part without a register (``asl_fbtx_pick``, ``asl_ctb_decode``) is timed
against a virtual clock. Where the block's delays do not hold, a parent sets
its maximum port delays in ``config.mk`` (``ASL_PORT_DELAY_*``, with the
reason beside each), and a part takes them from its routed parent (section
2.3).

2.3 Port budgets
----------------

Port budgets make the unit runs add up to the block. A signal between two
units has one clock period less the uncertainty (3,075 ps) from the sender's
clock edge to the receiver's flop, and each unit run sees only its own share.
The sender's maximum output delay and the receiver's maximum input delay must
add up to at least 3,075 ps plus 200 ps for the route between the units,
which no unit run sees.

``make port-budget`` (``syn/port_budget.py``) elaborates the full build in
Yosys with its hierarchy kept, flattens each unit instance and classes every
unit port. It pairs each output with its receiving inputs through
``rtl/asl_top.v`` and writes the delays of each port into
``syn/port_budget.tcl`` (generated, committed), which
``syn/constraints.sdc`` applies in every unit run.

The port classes and their maximum delays are given in the table below.

======================================================  ========================  ========================
Connection                                              Sender output delay, ps   Receiver input delay, ps
======================================================  ========================  ========================
From an output driven straight by a flop                2,675                     600
Logic into an input that reaches flop D pins only       600                       2,675
Logic on both sides                                     split listed in           split listed in
                                                        ``port_splits``           ``port_splits``
To or from a block port                                 800                       800
From the unit's reset stage in ``asl_top`` (``rst_n``)  none                      1,200
======================================================  ========================  ========================

The ``rst_n`` of a unit is driven by its own reset stage flop in
``asl_top`` (section 1.3) through a reset tree that no unit run sees. Its
maximum input delay is 400 ps for the flop (``reg_launch``) and 800 ps for
the tree (``reset_tree``). Its minimum is the 30 ps of every unit input, the
flop's clock-to-Q at BC with no credit for the tree, so removal is checked as
strictly as hold. The same delays are written for the ``rst_n`` of every part
and parent of the layout runs (``PNR_UNITS`` and ``PNR_PARENTS`` in the
Makefile) whose ``rst_n`` is wired from its unit's, which are
``asl_chg_lane``, ``asl_ctb_arrival``, ``asl_ctb_scrub_bank`` and
``asl_ctb_tol``. The script stops if such a part's ``rst_n`` comes from
anything else. In ``asl_fbtx``, ``rst_n`` reaches ``pick_ready`` through
gates, which leaves 1,075 ps inside the unit against the 800 ps output delay
of the block port.

The splits of ``port_splits`` in ``syn/constraints.sdc`` carry their reasons.
For hold, a unit output must stay stable for 30 ps after the clock, which a
flop's clock-to-Q at BC (at least 34 ps) gives without a buffer, and its
receivers take those 30 ps as their minimum input delay. The receiver's run
then carries the clock uncertainty of the path, and the sender's run checks
only the 30 ps, which with the 50 ps uncertainty is a minimum output delay of
+20 ps. The uncertainty is charged on one side only because charging it on
both makes both runs add hold buffers for it, and ``asl_fbrx``, whose outputs
are almost all flops, then runs out of hold buffers in clock tree synthesis.
Block ports keep 50 ps and -50 ps. A path from a unit input through gates to
a unit output must keep at least 300 ps inside the unit.

The script stops without writing the file when a logic-to-logic connection is
not listed, when a listed split has no such connection, when a split adds up
to less than 3,275 ps, or when a path through a unit has less than 300 ps.
Parts keep the block's delays or their ``ASL_PORT_DELAY_*`` values until their
parent has a run.

A part whose parent has been routed takes its maximum port delays from that
parent. ``make part-budget-PART`` (``syn/part_budget.tcl``) reads the
parent's routed netlist, SPEF and SDC with the WC and BC models of its parts,
and takes the latest WC arrival at every input pin and the WC required time at
every output pin of each instance of the part, referred to the clock arrival
at that instance's ``clk`` pin. The worse of the instances is written for each
port into ``syn/budgets/PART.sdc`` (generated, committed), with the parent's
input transitions and output loads, and ``config.mk`` gives that file to the
part's run in place of ``syn/constraints.sdc``. The delays are then referred
to a macro clock pin by the insertion delay of the part model that the parent
was timed with, as in a unit run, so the part's own insertion delay cancels.
The minimum delays keep the block's values, because the BC arrivals of the
parent of the release 1.0 RTL, referred to the ``clk`` pin, left
``asl_chg_bank`` 174.7 ps short of hold before repair, and hold repair
stopped at its buffer cap. The script stops
without writing the file when a file, model, clock value or report line is
missing or cannot be read, and a port that no parent path reaches takes the
block's delay and is listed in the file. ``asl_chg_bank`` and
``asl_fbtx_pick`` have budgets.
In the routed ``asl_chg_lane`` of the release 1.1 RTL, after its post-route
repair, the bank pins have at least 170.1 ps of WC setup slack (from
``chg_rd_en_s8`` through the bank to ``chg_wr_done``) and at worst -1.7 ps
of BC hold slack (``chg_buf_slots_q``).

``asl_fbtx_pick`` has no clock pin. Its delays are referred to the parent's
clock source, so they include the parent's clock latency at the launching
and capturing flops, and the part is timed against a virtual clock. Its
minimum delays keep the block's port values (50 ps in, -50 ps out), which
``syn/constraints.sdc`` gave it before. In the routed ``asl_fbtx`` its pins
have at least 339.2 ps of WC setup slack (from ``pick_ptr`` to ``pick_tag``)
and at least 206.9 ps of BC hold slack.

2.4 Floorplans
--------------

A unit sets its own utilization (``ASL_UTIL_*``) and can set a placement
density (``ASL_DENSITY_*``) or a fixed die (``ASL_DIE_*``), with the reasons
in ``config.mk``. ``asl_flt`` takes 40%, because at 25% hold repair after
clock tree synthesis stopped at its buffer cap 143 ps short at the macro
address pins, and at 50% the power grid could not fill a 1 um channel left by
macro placement (PDN-0179). ``asl_dre`` takes 30% with its cells spread to a
density of 0.40, because three detailed routes of its adder and compare trees
at 35% and the common density of 0.55 were stopped with 5,256 to 8,798
violations left.

A unit with RAM macros can fix its macro placement in a file
(``ASL_MACROS_*``). Every pin of the platform's stand-in RAMs is on one edge,
and the macro placer tends to turn that edge toward the die boundary, which
leaves the macro clock pins at the end of long unbuffered clock wires.
The whole ``asl_chg_lane`` stood its eight macros in two abutting columns of
four on a die half again as tall as it is wide, with every pin edge toward
the cells between the columns. ``syn/asl_chg_lane_macros.tcl`` now stands
the lane's two bank parts in one column on a 200 by 492 um die, with bands
of cells below, between and above them, where the bank ports are.
``syn/asl_chg_bank_macros.tcl`` places the four macros of a bank in two
abutting pairs against the left and right edges of a 150 by 181 um die, with
the pin edges toward the cells between the pairs, and the bank's 1,118 port
bits take the top and bottom edges over that channel only.
``syn/asl_fbtx_macros.tcl`` stands the four pick macros of the ``asl_fbtx``
parent in one column against the left edge of a 200 by 186 um die, which
takes no ports on that edge.

The RAM macros hold their inputs 50 ps after the clock, and clock tree
synthesis builds the macro clock as a tree of its own.
``syn/asl_chg_lane_cts.tcl``, run by the flow after clock tree synthesis of
``asl_chg_lane``, puts clock buffers in front of the root of the register
tree until every macro or bank input meets hold (stopping at 0 ps), then
runs the flow's hold repair. In the parent the bank inputs met hold with no
such buffer. A bank has no register, so every input bit needs hold buffers,
and it takes the second repair of section 2.5 alone.

2.5 Hold repair
---------------

A unit whose hold repair after clock tree synthesis needs more buffers than
the flow allows (20% of the cells) repairs hold twice. The flow's own repair
runs at a lower margin (``ASL_HOLD_MARGIN_*``), and ``syn/pnr_hold.tcl``, run
by the flow after clock tree synthesis, repairs hold again at the unit's
margin with a higher buffer cap (``ASL_HOLD_REPAIR_*``) and legalizes the
placement.

Hold is not repaired after detailed routing, so the margin must cover the
change from estimated to extracted parasitics (about 6 ps in ``asl_lane``,
12 ps in ``asl_sel`` before its tie tables and 20 ps with them). The SDC's 50 ps uncertainty also applies to hold, so
every back-to-back flop pair is about 10 ps short of hold at BC before repair.

The two repairs are given in the table below.

============  =================  ==================  ============  ==================  ===================
Unit          First margin, ps   Second margin, ps   Hold buffers  Routed BC hold, ps  Make target
============  =================  ==================  ============  ==================  ===================
``asl_lane``  1                  10                  1,991         3.9                 ``make pnr-lane``
``asl_sel``   5                  20                  4,166         0.1                 ``make pnr-sel``
``asl_flt``   5                  20                  2,275         -46.3, then -11.9   ``make pnr-flt``,
                                                                   after the repair    ``make pnr-eco-flt``
                                                                   on the routed
                                                                   layout (section
                                                                   2.7)
============  =================  ==================  ============  ==================  ===================

``make pnr-eco-UNIT`` repairs hold on the routed database with extracted
parasitics (``syn/pnr_hold_eco.tcl``). It keeps the routed layout as
``6_final_pre_eco.*``, starts from that copy on every run and rewrites
``6_final.*`` without the GDS. Its incremental detailed routing still visits
the whole die, so it needs about as much free memory as the full route of the
unit.

2.6 Results
-----------

Each run goes through the flow's ``finish`` step. ``syn/pnr_corners.tcl``
then reads the routed database with its extracted parasitics and writes the
cell count, area, routed and unrouted nets, setup and hold slack and TNS,
recovery and removal slack and TNS at the WC and BC corners and vectorless
power into ``7_corners.rpt``. The setup and hold figures are the worst of
every check, recovery and removal included. A run whose flops have
asynchronous pins but no recovery or removal check stops there. A run
with macros also gets the clock records described at the end of this
section.
``syn/pnr_table.py`` turns those reports into the rows below. It exits with
status 1 if a report, section or line cannot be read, and with status 2 if a
run has an unrouted net, a router DRC violation, or a negative slack or TNS
of setup, hold, recovery or removal. A report without the recovery and
removal record of each corner cannot be read. Power uses the tool's default activity (0.1 toggles a cycle on
inputs). Run time and peak memory cover the flow's steps at two cores on a
machine shared with other runs, so times are up to three times those of an
idle machine.

The size, routing and run figures of each run are given in the table below.

========================  ======  ======  ========  ======  ========  ===  ========  =======  ==============================
Unit                      Cells   Macros  Cell      Routed  Unrouted  DRC  Run time  Peak GB  Make target
                                          area um2  nets                   h:mm
========================  ======  ======  ========  ======  ========  ===  ========  =======  ==============================
``asl_hash``              13,024  0       2,062.7   13,549  0         0    0:18      4.6      ``make pnr-hash``
``asl_fbrx``              922     0       110.7     1,044   0         0    0:03      1.1      ``make pnr-fbrx``
``asl_age``               2,455   0       317.2     2,517   0         0    0:07      1.6      ``make pnr-age``
``asl_lane``              9,176   0       1,245.9   9,739   0         0    0:19      2.9      ``make pnr-lane``
``asl_sel``               41,475  0       5,995.7   42,229  0         0    1:01      15.8     ``make pnr-sel``
``asl_csr``               25,800  0       3,106.0   26,218  0         0    1:47      8.3      ``make pnr-csr pnr-eco-csr``
``asl_dre``               22,113  0       3,043.7   22,440  0         0    1:08      8.7      ``make pnr-dre``
``asl_flt``               26,403  8       30,484.0  26,698  0         0    1:03      19.1     ``make pnr-flt pnr-eco-flt``
``asl_fbtx_pick``         6,578   0       704.0     6,653   0         0    0:31      1.7      ``make pnr-fbtx_pick``
``asl_fbtx``              37,009  4       12,237.9  41,699  0         0    3:02      22.1     ``make pnr-fbtx pnr-eco-fbtx``
``asl_ctb_queue``         1,066   0       139.3     1,141   0         0    0:22      1.2      ``make pnr-ctb_queue``
``asl_ctb_tol_queue``     994     0       126.9     1,053   0         0    0:34      1.3      ``make pnr-ctb_tol_queue``
``asl_ctb_decode``        4,799   0       512.6     5,315   0         0    0:04      1.3      ``make pnr-ctb_decode``
``asl_ctb_arrival``       10,692  0       1,333.4   10,767  0         0    0:25      3.8      ``make pnr-ctb_arrival``
``asl_ctb_tol_arrival``   9,089   0       1,155.2   9,153   0         0    0:32      3.2      ``make pnr-ctb_tol_arrival``
``asl_ctb_scrub_bank``    4,874   0       516.7     5,991   0         0    0:08      2.1      ``make pnr-ctb_scrub_bank``
``asl_chg_bank``          5,785   4       11,635.5  7,668   0         0    0:12      8.7      ``make part-budget-chg_bank pnr-chg_bank``
``asl_chg_lane``          21,737  2       56,897.6  24,662  0         0    1:16      13.6     ``make pnr-chg_lane pnr-eco-chg_lane``
``asl_skew``              4,120   8       2,688.0   4,950   0         0    0:38      3.8      ``make pnr-skew``
``asl_gap``               45,235  5       6,428.7   45,551  0         0    1:53      13.2     ``make pnr-gap``
========================  ======  ======  ========  ======  ========  ===  ========  =======  ==============================

The timing and power figures of the same runs are given in the table below
(slack, TNS and power at the corner named).

========================  ========  ======  =======  ========  ======  =======  =====  ===============================  ==============================
Unit                      WC setup  WC TNS  WC hold  BC setup  BC TNS  BC hold  Power  Result                           Make target
                          ps        ps      ps       ps        ps      ps       WC mW
========================  ========  ======  =======  ========  ======  =======  =====  ===============================  ==============================
``asl_hash``              248.5     0.0     44.9     328.3     0.0     3.9      4.00   met                              ``make pnr-hash``
``asl_fbrx``              255.6     0.0     28.9     334.2     0.0     12.5     0.10   met                              ``make pnr-fbrx``
``asl_age``               40.4      0.0     49.5     302.6     0.0     7.3      0.53   met                              ``make pnr-age``
``asl_lane``              132.1     0.0     31.9     278.4     0.0     3.9      1.47   met                              ``make pnr-lane``
``asl_sel``               85.2      0.0     52.2     328.5     0.0     0.1      11.53  met                              ``make pnr-sel``
``asl_csr``               64.6      0.0     47.6     250.0     0.0     3.2      3.81   met                              ``make pnr-csr pnr-eco-csr``
``asl_dre``               689.5     0.0     63.9     1123.7    0.0     6.3      1.93   met                              ``make pnr-dre``
``asl_flt``               181.9     0.0     25.8     283.8     0.0     -11.9    10.42  not met: hold -11.9 ps at BC     ``make pnr-flt pnr-eco-flt``
``asl_fbtx_pick``         227.0     0.0     88.3     1364.0    0.0     16.6     0.38   met                              ``make pnr-fbtx_pick``
``asl_fbtx``              115.3     0.0     26.6     234.6     0.0     3.2      5.37   met                              ``make pnr-fbtx pnr-eco-fbtx``
``asl_ctb_queue``         618.7     0.0     23.6     1089.4    0.0     9.0      0.24   met                              ``make pnr-ctb_queue``
``asl_ctb_tol_queue``     758.8     0.0     25.2     1150.6    0.0     9.0      0.23   met                              ``make pnr-ctb_tol_queue``
``asl_ctb_decode``        671.8     0.0     67.3     1104.1    0.0     4.2      0.26   met                              ``make pnr-ctb_decode``
``asl_ctb_arrival``       921.4     0.0     43.1     1274.1    0.0     7.4      0.75   met                              ``make pnr-ctb_arrival``
``asl_ctb_tol_arrival``   1042.7    0.0     68.7     1263.1    0.0     4.7      0.46   met                              ``make pnr-ctb_tol_arrival``
``asl_ctb_scrub_bank``    1127.6    0.0     34.4     1307.3    0.0     5.4      0.68   met                              ``make pnr-ctb_scrub_bank``
``asl_chg_bank``          59.0      0.0     76.5     250.7     0.0     16.3     4.22   met                              ``make part-budget-chg_bank pnr-chg_bank``
``asl_chg_lane``          170.1     0.0     6.7      693.6     0.0     -1.7     4.24   not met: hold -1.7 ps at BC      ``make pnr-chg_lane pnr-eco-chg_lane``
``asl_skew``              195.8     0.0     47.0     311.4     0.0     6.2      15.73  met                              ``make pnr-skew``
``asl_gap``               60.6      0.0     41.5     315.3     0.0     5.7      12.31  met                              ``make pnr-gap``
========================  ========  ======  =======  ========  ======  =======  =====  ===============================  ==============================

The ``asl_skew``, ``asl_gap``, ``asl_fbrx``, ``asl_age``, ``asl_lane``,
``asl_fbtx_pick``, ``asl_csr`` and ``asl_ctb_tol_arrival`` rows were run on
the release 1.2 RTL (``asl_age`` and ``asl_gap`` at commit 7132328, after
the window counter change of section 1.1, ``asl_ctb_tol_arrival`` at
d810330, and the others at 408e01b, whose files of those units are those of
this tree), and ``syn/pnr_table.py`` prints their RTL as current.
``asl_fbtx_pick`` took the maximum port delays of
``syn/budgets/asl_fbtx_pick.sdc``, which come from the ``asl_fbtx`` parent of the release 1.0 RTL. ``asl_csr`` missed hold at BC
by 2.1 ps after ``make pnr-csr`` (setup met with 64.6 ps at WC) and met after
the post-route repair of ``make pnr-eco-csr``, whose figures are given. The ``asl_sel``, ``asl_chg_bank`` and
``asl_chg_lane`` rows were run on the release 1.1 RTL (``asl_sel`` at
da11f8f, the lane parent at 4a08a51 and ``asl_chg_bank`` at 438e7ef), whose
sources, include files and flow settings are those of this tree. The stamp
of the lane parent predates the script hash (``current, scripts not
stamped``), and ``asl_sel`` prints "scripts changed", because
``syn/pnr_corners.tcl`` has since gained the macro clock records, which a
run without macros does not write. The ``asl_fbtx`` parent row was run on
the release 1.2 RTL at commit 7132328, with the ``asl_fbtx_pick`` layout of
this table as its macros, and its figures are those after the post-route
repair of ``make pnr-eco-fbtx``. The ``asl_flt`` row was run on the release
1.0 RTL, and ``asl_flt`` has changed since (the write buffer of section 7 of
the design review, proved equal by ``make formal-wbuf_equiv``). The ``asl_ctb_tol_arrival`` run repeated the cells and
slacks of its run on the release 1.0 RTL. No run
folder of the other rows is left, so each of
them is dated by the commit that last changed its figures, in this file or
in the README that held the table before it. The run was made on the RTL of
that commit or earlier. The RTL it synthesized (the unit's own file, the
modules it instantiates, ``rtl/include/asl_defs.vh`` and ``rtl/lib/asl_cg.v``
where used) and its entries in ``syn/config.mk``, ``syn/constraints.sdc`` and
``syn/port_budget.tcl`` were compared with those of commit 2c93f6d. Since
those commits, ``asl_defs.vh`` has only gained localparams that none of these
units reads, the SDC and the budget file have changed only lane and flowlet
entries, and ``config.mk`` has changed only the settings of other runs. A
dating is sure where the RTL last changed before a setting that the run
needed was committed, or where the README of the row's commit names the RTL
of the run.

The result for each row is given in the table below.

=========================  ============  =============  ================  ===========  ======================================================
Row                        Figures from  RTL since      Constraints       Dating       Remarks
                                                        since
=========================  ============  =============  ================  ===========  ======================================================
``asl_hash``               31659c0       unchanged      unchanged         sure         RTL last changed before the unit budgets of the run
``asl_dre``                4d84d25       unchanged      unchanged         sure         RTL last changed before the die settings of the run
``asl_ctb_queue``          7dd5436       logic changed  delays unchanged  not settled  run on the queue of 647ebe7 or an older one, and
                                                                                       41f647f and 4b2e79e then moved the flush onto the
                                                                                       register writes and took the drop and the count from
                                                                                       the new lanes without slot ranks
``asl_ctb_tol_queue``      7dd5436       logic changed  delays unchanged  not settled  as ``asl_ctb_queue``, at VALUE_W 3
``asl_ctb_decode``         2d8a02d       unchanged      unchanged         sure         the figures of 7dd5436, repeated on the epoch rename of
                                                                                       64bc7e7, its last RTL change
``asl_ctb_arrival``        2d8a02d       unchanged      unchanged         likely       RTL last changed in 4b2e79e, and the part had not been
                                                                                       laid out at 0f4cff4, an hour later
``asl_ctb_scrub_bank``     4d84d25       unchanged      unchanged         sure         module unchanged since it was split out in fc10228
=========================  ============  =============  ================  ===========  ======================================================

The rows differ in the port delays they were measured under:

- ``asl_hash``, ``asl_fbrx``, ``asl_age``, ``asl_lane``, ``asl_sel``,
  ``asl_csr``, ``asl_dre``, ``asl_flt`` and the ``asl_fbtx`` parent were
  measured under the unit port budgets of section 2.3.
- the ``asl_chg_lane`` parent takes 800 ps input and 400 ps output delays
  (``ASL_PORT_DELAY_asl_chg_lane``).
- the parts take the block's 800 ps port delays, referred to a register
  clock pin, because ``syn/port_budget.tcl`` holds no part ports until the
  parent has a run. ``asl_ctb_decode`` has no register and is timed against
  a virtual clock at those delays.
- ``asl_chg_bank`` takes the maximum delays of ``syn/budgets/asl_chg_bank.sdc``
  from the routed ``asl_chg_lane`` parent of the release 1.1 RTL after its
  post-route repair (section 2.3). Its worst WC setup path runs from
  ``chg_rd_en_s8`` to ``chg_wr_done``, which the parent leaves 470 to
  534 ps (528 to 590 ps in the parent of the release 1.0 RTL, under whose
  delays the bank had 79.6 ps of WC setup and 11.9 ps of BC hold slack).
  The lane parent of the tables was laid out with the bank of those earlier
  delays and has not been run again with this one. Under the block's delays (5,619 cells) it had 668.6 ps of WC
  setup slack and 14.0 ps of BC hold slack.
- ``asl_fbtx_pick`` takes the maximum delays of
  ``syn/budgets/asl_fbtx_pick.sdc`` from the routed ``asl_fbtx`` of the
  release 1.0 RTL, referred
  to the parent's clock source (section 2.3). Its path from ``pick_ptr`` to
  ``pick_end`` (31 levels) starts and ends at flops of ``asl_fbtx``.
  ``pick_ptr`` arrives 791.0 to 821.7 ps after the clock edge, and
  ``pick_end`` takes output delays of -242.2 to -237.1 ps, which leaves that
  path at least 2,490 ps. The worst WC setup path now runs from ``pick_ptr``
  to ``pick_tag`` (output delays -150.1 to -69.9 ps), which leaves 2,323 ps.
  Under the earlier fixed delays of 400 ps in and 100 ps out (2,575 ps on
  every path), the part had 6,699 cells, 524.4 ps of WC setup slack and
  19.8 ps of BC hold slack. At the block's 800 ps the ``pick_end`` path
  missed setup by 215 ps.

Every row was measured while ``rst_n`` was a false path in the unit, part
and parent runs, so no row has a recovery or removal figure, and
``syn/pnr_table.py`` cannot read their reports, which have no reset record,
until the runs are repeated.

The ``asl_ctb_queue`` and ``asl_ctb_tol_queue`` rows are the merge queues
alone, which were the parts before the arrival bank module took them in. The
current ``config.mk`` no longer sets up either run, so neither row can be
repeated as it was measured. The ``asl_ctb_arrival`` and
``asl_ctb_tol_arrival`` rows are the arrival bank parts with those queues
inside.

The ``asl_sel`` run ran to global routing at three cores, and its detailed
routing, stopped twice (section 2.7), was run again from the saved global
route at six cores with no other layout beside it. Its run time counts the
last start of each step. ``asl_flt`` and
``asl_dre`` were run at six and four cores. The ``asl_fbtx`` parent ran at
two cores up to global routing and at four from detailed routing on, which
took 46 minutes and set the peak of 20.0 GB.

The RTL column tells whether a run was made on the sources and scripts of
this tree. ``make pnr-UNIT`` writes a stamp (``rtl_stamp.txt``) into the run
folder when it starts, and the stamp holds two hashes. The RTL hash covers
the files of the unit's module hierarchy (parts left out), the include
files, the SDC, the port budgets and the lines of ``config.mk`` that the
unit's run reads. The script hash covers the project scripts that the run
sources. These are the ``syn/*.tcl`` and ``syn/*.py`` files named in the
recipe of the Makefile's ``pnr-%`` rule (``syn/pnr_corners.tcl``) and in the
``config.mk`` lines that the unit reads, and any project script that one of
them sources by name. A ``config.mk`` line counts only inside the ``ifeq``
and ``ifneq`` blocks that the unit takes, and a condition that the table
script does not decide counts as taken. Files already in the RTL hash
(``syn/port_budget.tcl``) and ``syn/pnr_table.py`` itself are left out. For
example, ``asl_hash`` stamps ``syn/pnr_corners.tcl`` alone, ``asl_sel`` adds
``syn/pnr_hold.tcl``, and ``asl_chg_lane`` adds its clock tree and macro
placement scripts and ``syn/pnr_parent_pdn.tcl``. The scripts of ``make
pnr-eco-UNIT`` and ``make pnr-abstract-PART`` are not stamped, because those
targets write no stamp.

The states of the RTL column are listed in the table below. COMMIT is the
commit of the tree when the stamp was written, followed by ``-dirty`` when a
stamped file had uncommitted changes, or ``none`` for a copy of the tree
outside its checkout.

=========================================  ==================================================
RTL column                                 Stamp against this tree
=========================================  ==================================================
``current``                                both hashes equal
``earlier (COMMIT)``                       RTL hash differs
``scripts changed (COMMIT)``               RTL hash equal, script hash differs
``current, scripts not stamped``           stamp without a script hash, RTL hash equal
``earlier (COMMIT), scripts not stamped``  stamp without a script hash, RTL hash differs
``no stamp``                               no stamp in the run folder
=========================================  ==================================================

A stamp without a script hash was written before scripts were stamped, and
its RTL hash is read as before. The flow does not synthesize again when only
an include file, the SDC or ``config.mk`` changed, so a rerun on a finished
folder after such a change is stamped with sources that its layout did not
see. The RTL column does not change the exit status.

Routing moves the clock pins of the macros against those of the registers,
which the placement estimate after clock tree synthesis does not show
(section 2.7). In a run with macros (instances whose master is a block, RAM
macros and part abstracts alike), ``syn/pnr_corners.tcl`` therefore writes
the BC clock arrivals at the macro and register clock pins, with the SPEF
that the timing records use. Each arrival is the capture clock arrival of
the worst hold path at one data pin, the highest of those at a macro and
the minimum, mean and maximum over the register data pins. The records are
listed in the table below. ``syn/pnr_table.py`` checks them and does not
tabulate them.

======================================================================  ==================================================
Record                                                                  Content
======================================================================  ==================================================
``clock_bc registers pins N of M min_ps MIN mean_ps MEAN max_ps MAX``   N of the M register data pins have a hold path
``clock_bc registers none``                                             the run has no register
``clock_bc registers no_hold_path``                                     no register data pin has a hold path
``clock_bc macro PIN clk_ps ARRIVAL shift_ps SHIFT``                    SHIFT is ARRIVAL minus MEAN, and is left out
                                                                        when there is no MEAN
``clock_bc macro PIN no_hold_path``                                     no data pin of the macro has a hold path
``clock_bc macro INSTANCE no_clock_pin``                                the macro has no clock pin (the pick parts)
======================================================================  ==================================================

The records for the ``asl_chg_lane`` parent of the tables above are given in
the table below, against the estimate that ``syn/asl_chg_lane_cts.tcl``
prints after its repair. The estimate comes from ``make pnr-chg_lane``. The
routed figures come from the corner step of ``make pnr-eco-chg_lane`` run
again with the current script on a copy of that run folder, so they are
taken after the post-route repair (67 hold buffers). The figures of section
2.7 (52.7, 91.7 and 115.7 ps) were taken before that repair, and differ from
these by up to 1.6 ps.

=================================  ==============  ==============  =========
BC clock arrival                   After CTS, ps   Routed, ps      Change, ps
=================================  ==============  ==============  =========
Registers, mean of 1,631 pins      376.5           261.6           -114.9
Registers, minimum to maximum      320.1 to 602.6  237.3 to 408.7
Bank 0 clock pin                   269.6           217.5           -52.1
Bank 1 clock pin                   269.4           179.3           -90.1
Bank 0 less the register mean      -106.9          -44.1           62.8
Bank 1 less the register mean      -107.1          -82.3           24.8
=================================  ==============  ==============  =========

2.7 Open layout work
--------------------

The layout of the block is not complete. The runs below miss their target,
have not finished, or met only after several attempts.

``asl_sel`` with its tie tables (``make pnr-sel``, 28,892 cells and 4,536 um2
after synthesis, against 13,482 cells before them) is past the 20,000 cells
at which units are laid out in parts, and it was laid out whole under the
unit budgets. The first attempt, at 30%, met after clock tree synthesis
(hold repair added 1,558 buffers for 979 endpoints, and 80.5 ps of WC
setup slack was left on estimated parasitics) and routed globally without overflow at 14% of the
routing resources. Detailed routing left 12,117 violations after its first
pass (36.6 minutes at three threads, 12.6 GB), mostly end-of-line keep-out,
shorts and spacing on M2 and M3 among the tie table's 5,120 flops, their 512
clock gates and the read select, and was stopped in its second pass at 9,048
violations, because the memory was needed for the ``asl_chg_lane`` parent.

The second attempt takes the remedy of ``asl_dre``, 25% and a placement
density of 0.40 (``ASL_UTIL_asl_sel``, ``ASL_DENSITY_asl_sel``). Clock tree
synthesis met (4,166 hold buffers from the two repairs, 19.9 ps of hold and
47.3 ps of WC setup slack on estimated parasitics), and global routing
finished without overflow at 13% of the resources. Detailed routing was
stopped twice beside other runs, once by the machine's memory and once at
6,295 violations at 90% of its first pass (7,731 at that point in the first
attempt) for lack of time. Run again from the saved global route at six
threads with no other layout beside it, it converged in five iterations
(10,385, 1,407, 679, 19 and 0 violations) in 44.7 minutes at 16.2 GB, and
the unit met (section 2.6). Extraction took 19.8 ps of the hold slack, so
0.1 ps is left at BC. The tie tables would take about 16,000 fewer cells in
one 128 by 64 two-port register file a tile (``asl_ram_rf``, four groups a
row written through the bit mask), which has not been tried.

``asl_flt`` (``make pnr-flt``, eight macros, 40%) is routed with no DRC
violation and meets setup at both corners, but misses hold at BC. After
``make pnr-flt`` it missed by 46.3 ps at BC and 35.9 ps at WC. The failing
endpoints were the address and write data inputs of the RAM macros, driven
from the sweeper and the write buffer through two or three gates. After
routing, the macro clock pins are about 53 ps later than the register clock
pins at BC, while the second hold repair after clock tree synthesis (section
2.5) had left them 20 ps of slack on estimated parasitics. ``make
pnr-eco-flt`` then repaired hold on the routed layout with extracted
parasitics at a 3 ps margin (354 endpoints, 661 buffers, +3.1 ps before the
incremental route) and routed again with 0 violations, which left WC hold at
25.8 ps and BC hold at -11.9 ps, so the incremental route lost about 15 ps.
The table of section 2.6 gives the figures
after that repair, with a run time and peak memory that cover both targets'
last steps. A later ``make pnr-flt`` added 110 ps of hold uncertainty at the
eight macro clock pins for the second repair after clock tree synthesis
(``ASL_HOLD_REPAIR_asl_flt`` = 20 50 110, the SDC's 50 ps plus 60 ps for
the measured shift), which inserted 2,186 hold buffers and left 20 ps of
estimated slack. It routed with no violation in 1 h 28 min at 17.9 GB and
met setup (159.1 ps WC), but missed hold by 40.7 ps at BC (TNS -3,702.7 ps)
and 34.2 ps at WC, worst from the sweeper's write data to the bank 7 macro,
whose clock pin was 54 ps later than the register's. The unit keeps the
repair of its best figure. On the RTL before the lane and flowlet change, one repair at
10 ps missed by 1.154 ps on one port input.

``asl_chg_lane`` was first laid out whole, with its eight macros in the
columns of section 2.4. Hold repair after clock tree synthesis met hold, and
global routing finished without overflow (23,607 nets), but detailed routing
ran out of memory twice (stopped at 15 GB at two cores, and at 19.7 GB at
four cores early in its second pass). About 1,200 endpoints led by
``chg_slot_s9`` missed hold by up to 102 ps before repair in those runs, and
their cause was not found.

The lane is now a parent of two ``asl_chg_bank`` parts (section 2.1). The
first bank run routed with two M4 spacing violations, where ``rd_out[0]`` of
each upper macro sits 0.048 um above the abutment, and missed BC hold by
5.1 ps after a hold repair at 10 ps. With the upper macros turned over and
the repair at 25 ps (2,279 hold buffers), the bank met. The parent
(``make pnr-chg_lane``, the two banks in one column on a 200 by 492 um die)
met hold after clock tree synthesis with no clock buffer in front of the
register tree and 2,263 hold buffers, routed globally without overflow and
in detail with no violation at 11.5 GB, and missed BC hold by 18.8 ps.
``make pnr-eco-chg_lane`` then repaired hold on the extracted parasitics and
routed again with no violation, which left BC hold at -2.3 ps (the figure in
the best of the two attempts on the release 1.0 RTL) at 13.8 GB. The bank was then laid
out again under port delays taken from this parent (section 2.3).

The parent was laid out again with the weighted remap (``make pnr-chg_bank``,
``make pnr-abstract-chg_bank``, then ``make pnr-chg_lane``, section 2.6),
with one attempt at its hold miss different in kind from the repairs after
routing. ``syn/asl_chg_lane_cts.tcl`` gives the bank inputs a hold target of
40 ps (0 before), so that clock buffers in front of the register tree clock
the registers later than the banks, in place of hold buffers on every bank
input. The target covers the 28.8 ps that the worst path lost from clock
tree synthesis to routing in the earlier run. The chain took three buffers
(bank inputs +52.4 ps after clock tree synthesis), repair added 2,973 hold
buffers, and the parent routed with no violation at 12.5 GB but missed BC
hold by 7.9 ps, from the ports ``chg_buf_mask_q`` and ``chg_buf_slots_q`` to
bank 0. At BC, extraction after routing puts the register clocks 115.7 ps
earlier on average than the estimate after clock tree synthesis, and the
clock pins of banks 0 and 1 only 52.7 and 91.7 ps earlier, so bank 0 is
clocked 63.0 ps later against the registers than clock tree synthesis saw,
more than the target covers. A clock tree that accounts for the insertion
delay of the bank macros was already in effect, because the abstract's
Liberty carries it (73.8 to 79.8 ps at BC) and the installed clock tree
synthesis uses it. ``syn/pnr_corners.tcl`` now reports this shift on every
run with macros (section 2.6). ``make pnr-eco-chg_lane`` then
repaired hold on the extracted parasitics (67 hold buffers) and routed again
with no violation at 13.6 GB, which left BC hold at -1.7 ps (section 2.6),
the unit's best figure. The bank's port
delays (``syn/budgets/asl_chg_bank.sdc``) still come from the earlier parent
and have not been taken again from this one. The parent's routed netlist
passed ``make gate-smoke-chg_lane`` (four instances, 12,000 decisions) and
``make gate-random-chg_lane`` (204,019 decisions), with the banks inside it
as RTL.

``make pnr-fbtx`` (27,293 cells after synthesis, four of them the pick macros
from ``make pnr-abstract-fbtx_pick``) met only after the runs below. With the macros in
a square at the die centre (40%), hold repair after clock tree synthesis
stopped at its buffer cap with -268.9 ps left on a flop-to-flop path with no
logic (``fbtx_metric_q``), so the clock tree was skewed around the macros.
The same square with a 12 um channel through its centre stopped at the cap at
-41.8 ps. With the macro placer's own placement, global routing ended in
congestion (GRT-0116) over the macros.

The current run stands the macros in a column against the left edge, so the
cells fill one rectangle. Hold repair after clock tree synthesis met hold
(-99.1 ps on 1,739 endpoints before repair, +10.0 ps after 4,272 buffers) with
61.4 ps of WC setup slack on estimated parasitics. Global routing then ended
in congestion (GRT-0116, total overflow 29,643, all of it over the macros),
because 67 of the 152 signal pins of the pick abstract are on its left edge,
1.1 um from the die edge, and 14 are on its top and bottom edges, 0.1 um from
the next macro.

The pick part was then laid out again with its pins held to its right edge,
which faces the parent's cells (``make pnr-fbtx_pick``, met). The next parent
run met hold after clock tree synthesis with 3,413 buffers, but global
routing still ended in congestion (GRT-0116, overflow 4,451), nearly all of
it over the bottom pick macro, crossed by the nets of the ports on the bottom
edge below the column. With the ports also kept off the top and bottom edges
in front of the column, hold repair met hold with 4,537 buffers and global
routing finished without overflow. Setup slack after clock tree synthesis
fell to 1.6 ps, on the path from ``fbtx_tag_s4`` to the output port
``fbtx_tl_clr_tag``, because the ports moved away from the logic. Detailed
routing of that run was stopped twice in its first pass, when the machine ran
short of memory beside other runs (at 3.9 GB, and at 15.6 GB at four
threads). Started again from the global route with no other run beside it,
detailed routing reached 0 violations after eight iterations at a 20.0 GB peak, and
the parent met (section 2.6), with 42.7 ps of WC setup slack on the same path
and 2.6 ps of BC hold slack on the output port ``rsp_shim``. The port delays
of ``asl_fbtx_pick`` were then taken from this parent (section 2.3), and the
part was laid out again under them. That parent was not run again with the
part, and the release 1.2 parent below was laid out with its release 1.2
layout, whose delays still come from the release 1.0 parent.

The part ``asl_ctb_tol_arrival`` was laid out again on the release RTL with
the figures of section 2.6 unchanged, and its abstract was written. The
parent (``make pnr-ctb_tol``, 30%) then stopped in detailed placement
(DPL-0036) on a wire buffer that repair had put inside a block of 40
register-file macros, which the macro placer had packed with their 2 um
halos touching, so the block held no row. With a 5 um halo, which leaves a
strip of rows between neighbouring macros, placement passed and hold repair
after clock tree synthesis met hold with 5,843 buffers, with 0.1 ps of WC
setup slack left. Global routing then overflowed over a block of six arrival
part macros, whose abstract blocks every routing layer, and the run was
stopped after 20 of its 30 extra iterations, so the parent has no routed
layout and no figures.

A third run on the release 1.2 RTL places the macros by script
(``syn/asl_ctb_tol_macros.tcl``). Each of the eight banks takes a band of a
330 by 624 um die, with its arrival part at the left end and its nine
register files in one row to the right, each file with an 18 um channel in
front of its pin edge, so the parts stand about 25 um apart. The part was
laid out again first (``make pnr-ctb_tol_arrival``, the figures of section
2.6 unchanged). The parent passed floorplan, macro placement, power grid and
pin placement, with the macros at 21% of the core, but global placement
estimated 5,067, 5,010 and 4,949 routing overflow over 12% of the tiles in
its three routability passes, with the top 2% of tiles at 1.15, without
improving. Most of the port wire is the 4,096 read-data bits, which cross
the files on M5 to M7 to reach the right edge. The run was stopped in its
fourth routability pass for the landing time, and global routing was not
reached. A smaller die with the files nearer their ports, or an abstract
that leaves the upper layers (M5 to M7) to the parent, has not been tried.
After these three runs the parent is not run again for release 1.2. Its best
figures are those of the second run, hold met after clock tree synthesis with
5,843 buffers and 0.1 ps of WC setup slack on estimated parasitics, with no
global route.

``asl_gap`` (``make pnr-gap``, five register-file macros, 45%) has 44,866
cells after its unit synthesis, of which 24,491 are the age flops and their
reads in ``asl_gap_age`` (26,573 in the block netlist of ``make synth``,
section 1.2), so it is past the 20,000 cells at which units are
laid out in parts. It was laid out whole. The macro placer raised the
utilization to 63% to fit the macros, hold repair after clock tree synthesis
added 1,490 buffers, and global routing finished without overflow at 19% of
the routing resources with 26.6 ps of WC setup slack on estimated
parasitics. The first detailed routing, at two threads, left 16,140
violations after its first pass (46.7 minutes, 11.8 GB) and was stopped in
its second pass for memory. It was then run again from the saved global
route, with the RTL stamp unchanged, at six threads with no other large
layout beside it. The violations fell to 2,978, 2,283 and 77 in the next
three passes, mostly end-of-line keep-out on M2, and to none in the eighth pass,
63 minutes and 13.2 GB at peak. The routed unit met at both corners with
the figures of section 2.6, whose run time counts the last start of each
step.

The ``asl_fbtx`` parent was laid out on the release 1.2 RTL (``make
pnr-fbtx``), with the pick part of section 2.6 as its macros. Global routing
finished without overflow at 23% of the routing resources, with 37,003 cells
and 92.0 ps of WC setup slack on estimated parasitics. The first detailed
routing, at three threads, was stopped in its second pass, because the
memory was needed for the continuous-integration run. Started again from
the saved global route with the RTL stamp unchanged and no other large
layout beside it, detailed routing went from 12,973 violations after its
first pass (mostly end-of-line keep-out on M2) to 2,358, 1,695, 56, 2, 2
and 0 in the seventh pass, in 83 minutes at three threads and 20.0 GB at
peak. The routed parent met setup at both corners
with 115.0 ps at WC and missed hold at BC by 0.3 ps on the output port
``rsp_shim[7]``, from a flop of the response shim of lane 0. The post-route
repair of ``make pnr-eco-fbtx`` added 6 hold buffers on extracted parasitics
and left no routing violation, and the parent then met with 3.2 ps of BC
hold slack and 115.3 ps of WC setup slack (section 2.6). Its peak memory of
22.1 GB came from the repair's detailed route, which ran at four threads.
The ``asl_ctb_tol`` parent, which holds the pointer words and result slots
of the adaptive gap, has no layout on any RTL, as above.

``asl_ctb`` and ``asl_chg`` have no parent run, so their logic outside the
parts has no layout, and the port delays that their parts take from
``config.mk`` have not been checked against a parent. ``make outside-ctb``
and ``make outside-chg`` synthesize that logic with the parts and RAM macros
as black boxes and count it, as given in the table below.

===========  ===================================  ============  ======  ==========  ===============  =====================
Unit         Parts                                Std cells     Flops   Ports       Part instances   Make target
                                                                        (bits)
===========  ===================================  ============  ======  ==========  ===============  =====================
``asl_ctb``  ``asl_ctb_arrival``,                 10,952        281     33 (4,998)  19               ``make outside-ctb``
             ``asl_ctb_decode``,
             ``asl_ctb_scrub_bank``,
             ``asl_ctb_tol``
``asl_chg``  ``asl_chg_lane``                     27,872        2,213   29 (1,425)  4                ``make outside-chg``
===========  ===================================  ============  ======  ==========  ===============  =====================

The logic of ``asl_chg`` outside its parts is above the 20,000 cells at which
a unit is laid out in parts, so a parent run would first need a further
split.

3 Gate-level simulation
=======================

The standard cells use the ASAP7 platform's Verilog models from the flow
installation. The platform's RAM models do not match the macros' Liberty
views, so ``dv/gate/asl_gate_macros.v`` models the three macros as the RAM
wrappers' RTL models behave. The block netlist is taken from
``GATE_NETLIST``, by default the output of ``make synth``.

3.1 Reset from unknown state
----------------------------

``make gate-xstart`` simulates synthesized netlists in Icarus from unknown
state. It checks that every control output (``dec_valid``, ``pick_ready``,
``rsp_valid``, PREADY, PSLVERR, ``irq``) is low in reset and in the two
cycles after, and known in every cycle. The block run (``make
gate-xstart-top``) then reads ID, STATUS and IRQ_STATUS, sends 16 cycles of
descriptors on every lane and counts the decisions. ``asl_csr`` is checked
the same way on its own synthesis netlist (``make gate-xstart-csr``) and on
its routed netlist (``make gate-xstart-csr-final PNR_WORK=...``).

The results are given in the table below.

==============================================  ====================================  ======  ===================================
Netlist                                         Run                                   Result  Make target
==============================================  ====================================  ======  ===================================
Block, release 1.2 netlist, 664,552 cells       2,278 cycles, 64 decisions            pass    ``make gate-xstart-top``
Block, release 1.1 netlist, 599,347 cells       2,278 cycles, 64 decisions            pass    ``make gate-xstart-top``
Block, release 1.0 netlist, 562,539 cells       2,278 cycles, 64 decisions            pass    ``make gate-xstart-top``
``asl_csr`` synthesis, 15,586 cells             reset check, 83 cycles                pass    ``make gate-xstart-csr``
``asl_csr`` routed, 20,808 cells                reset check, 83 cycles                pass    ``make gate-xstart-csr-final``
==============================================  ====================================  ======  ===================================

3.2 Block test
--------------

``make gate-block`` runs one top-level test on the block netlist in Icarus.
The reference model, run on its own, writes the stimulus and the expected
outputs. ``dv/gate/gate_block_stim.cpp`` steps the model through reset, the
init sweep and the traffic below, and writes three files into
``build/gate/block``: the value of every input port in every cycle, the
outputs that the model predicts in that cycle with a care bit for each, and
the numbers of rows, checked decisions, pick responses and reads.
``dv/gate/gate_block.v`` reads them with ``$readmemh``, drives the netlist
from unknown state (no initial values in the netlist or the RAM models) and
compares every output under its care bits in every cycle. It passes only with
no mismatch and with exactly the recorded numbers of checked decisions,
responses and reads. A missing, short or unknown file, or one without its end
row, fails before the first cycle. ``make gate-block-rtl`` runs the same
files on the RTL in Icarus with the behavioural RAM models.

The outputs are checked as given in the table below.

================================================================  ============================================================
Output                                                            Checked
================================================================  ============================================================
``dec_valid``, ``rsp_valid``, ``pick_ready``, PREADY, ``irq``     low in every reset cycle and in the two cycles after reset
``dec_valid``, ``rsp_valid``, ``pick_ready``                      every cycle from cycle 0
``dec_uplink``, ``dec_kind``, ``dec_stamp``                       every cycle with a decision
``rsp_shim``                                                      every response, under the model's mask
PREADY                                                            high in the access cycle of every write and in the
                                                                  second access cycle of every read, low in the first
                                                                  access cycle of a read and of a WIN_DATA transfer
PRDATA, PSLVERR                                                   in the completing cycle of every read under the model's
                                                                  mask, PSLVERR on every transfer
``irq``                                                           every cycle from cycle 0 except the 5 cycles after a
                                                                  change of IRQ_STATUS & IRQ_ENABLE and the 48 cycles after
                                                                  a COMMIT write (10,300 rows)
================================================================  ============================================================

A WIN_DATA write waits for the shadow table, and the specification gives no
upper bound, so the stimulus holds its access phase for up to 8 cycles and
fails when no PREADY comes in those 8 cycles. A read whose value the model
does not predict (FLT_WRITES among them) checks PSLVERR only, and 88 of the
94 reads are compared under the model's mask.

The stimulus is generated at build time from a fixed seed, and ``make
gate-block-stim`` prints its figures. Traffic runs on all four lanes over
groups 1 (uplinks 1 to 8 and 20 to 21) and 2 (uplinks 41 to 48) and the
uncommitted group 3 from cycle 1,990, so that the last descriptors of the
init are untracked. The test takes uplink 3 down through ``uplink_up`` and
uplink 44 through ADMIN_DOWN (ADMIN_HI), and turns CTRL.CONG_EN off for
250 cycles so that new flows on a down slot member remap. It then sends four
bursts of 60 cycles in which every lane carries a new flow to a leaf of one
from-leaf bank (bank 5, bank 2, then both again with 15% of the leaves in
other banks), so that both tiles read that bank until the reservation refuses
tile 1. Of the 29 reserved cycles, 28 refuse a request and 1 grants tile 1 on
another bank.

The weighted groups come next. WEIGHT0, 1, 2, 5 and 6 are written under
traffic with weights of 1 to 15 within each group (two fields of 0, stored
as 1, and two writes of one byte), and three are read back. Three bursts of
60 cycles then carry a new flow on every lane, so that both tiles choose in
every cycle and tied members run through their weights, with a one-byte
write to WEIGHT5 after the first. With CTRL.CONG_EN off, uplinks 4 and 43
down and uplink 2 ADMIN_DOWN, three more bursts remap starts by the weights
of the live members, with a one-byte write to WEIGHT0 after the second.
The test then writes WEIGHT5 with 0 and reads it back.

The last phase places congestion choices with a single minimum between tied
choices of the same group and tile. Transmit events go only to the loaded
uplinks 2, 5, 21 and 41 to 46, and to uplink 7 from the third round. DRE_CFG
is written with 0, which empties every estimator within 64 cycles, and after
about 80 cycles with 1, so that only the loaded uplinks rise again. WEIGHT0
and WEIGHT5 are written in between, which gives the spare members of group 1
(uplinks 1, 3, 4, 6, 7, 8 and 20) weights of 3, 1, 4, 2, 5, 5 and 6, and
uplinks 47 and 48 of group 2 weights of 4 and 3. Five rounds follow. In each,
six single leaves (512 to 557, one in each of banks 0 to 5) report all spare
members but one in each group as congested, through one feedback arrival a
cycle in place of the random arrivals. The free member reads 0 (1
in the third round), the others 1 to 4 more, and the free member moves on
by one in each round. After 70 cycles, 60 cycles of starts on every lane go
to the single leaves and to four tied leaves (614, 623, 632 and 641) that
report nothing, where the spare members tie. At the end the test reads
STATUS, IRQ_STATUS, COMMIT_STAT, GROUP_VALID0 and every counter from 0x100
to TILE_RSV (0x188).

The adaptive gap phase comes last, with GAP at 40 quanta, CTRL.SKEW_EN
set, PATH_CLASS written so that tag p has class (3p + p/8) mod 8, and
feedback pairs, stamps and skew reports arriving in the version 2 shim. Three
stamp sources send on tags of classes 0 to 4, so their windows store
results and the block sends skew reports for them in its pick responses, and
one sends on class 6 only, so its windows never store one. Skew reports for
five destination leaves, with GAP_MIN 6 and GAP_MARGIN 2, give gaps at
GAP_MIN, between GAP_MIN and GAP, and clamped to GAP from a large payload,
at STAMP_SHIFT 0 and above. Flows to those leaves are followed with idle
times between the adaptive gap and GAP, with CTRL.ADAPT_EN set and clear,
and SKEW_INFO is read for fresh, stale and unreported leaves. The writer
also fails unless the phase has stamp and report responses, stored results,
cycles with two stamp arrivals, adapted gaps at GAP_MIN, clamped and
shifted, flowlet starts that only the adaptive gap makes, hits inside it,
collisions of another flow judged by GAP beyond the adaptive gap, hits with
ADAPT_EN clear that the adaptive gap would have ended, and the three kinds
of SKEW_INFO read. It also fails on a stamp arrival in the cycle of a
STAMP_SHIFT write, because the specification does not say which shift
measures it, so the block test has no such case.

The phase ends with one batch for the bits of G. With GAP 3,072, GAP_MARGIN
1,900 and GAP_MIN 1,950, five reports give G of 2,047, 2,048, 1,950, 1,985
and 2,155, so every bit of G is 1 in one fresh report and 0 in another. On
every lane, new flows to those leaves are sent again after idle times of
exactly G and G+1 quanta, just under G and just over G+1. CLK_PERIOD is set
to 255 ns while the flows wait and to 64 ns, one quantum a cycle, while they
are sent, so the batch stays short and the ages are exact. Bits 9 to 11 of G
are decisive in the batch only because of these two CLK_PERIOD values. A bit
of G counts
as decisive for a decision of a followed flow whose class agrees with its
age and would change with that bit flipped, and the writer fails unless
every bit is decisive on every lane both when it is 1 and when it is 0, and
every lane takes first packets of new flows at an adaptive gap. The first
packet of a new flow cannot depend on G, so every decisive decision is on a
followed flow.

The writer fails when the stimulus lacks any of these cases (among them a
WEIGHT write of a value other than the reset, writes with a field of 0 and
with a partial PSTRB, a checked WEIGHT read, remaps among live members of
unequal weight with a total weight other than the live count, tied choices
among members of unequal weight, tie runs held and ended by the run count,
100 congestion choices with a single minimum, and 100 tied choices that
follow a single minimum of the same group and tile, of which 50 would take
another uplink had the single minima moved the tie state, all counted from
the model's traces), when the longest
run of cycles in which both tiles read one bank is not exactly 5, and unless
TILE_OVF and TILE_RSV are read with non-zero values, compared bit for bit,
that equal the refused and reserved requests in the model's traces.

The content of the stimulus is given in the table below.

==========================  ==============================================================
Item                        Count
==========================  ==============================================================
Cycles                      10,475 rows
Decisions                   21,089 (keep 14,168, congestion 3,045, hash 2,936, remap 167,
                            no path 773)
Flowlets                    5,751 starts, 236 collisions, 2,706 inherited installs
Tile requests               5,192, of which 1,586 get no tile and 28 of those are refused
                            by the tile reservation
Commits                     3 (two during the init, one under traffic)
WEIGHT transfers            10 writes (9 leave a value other than the reset, 4 hold a
                            field of 0, 4 with a partial PSTRB), 7 reads, all checked
Weighted decisions          149 remaps among live members of unequal weight, 2,390 tied
                            choices of which 1,245 among unequal weights, 922 held by
                            the run count and 250 runs ended, 256 decisions whose weight
                            vector differs from that of their first or last cycle
Single minima               655 congestion choices with a single minimum, 236 tied
                            choices that follow one in the same group and tile, of which
                            143 would take another uplink had it moved the tie state
Transmit events             27,695
Fabric arrivals             11,449 (303 with a bad version), of the others 1,375 without
                            a payload, 7,993 feedback pairs, 1,764 stamps and 14 skew
                            reports, with 125 cycles of two stamps
Pick responses              3,236 (2,724 feedback pairs, 482 stamps, 30 skew reports),
                            427 lane cycles held by ``pick_ready``
Adaptive gap                30 results stored, 328 decisions at an adaptive gap (312 below
                            GAP, 84 at GAP_MIN, 16 clamped, 32 at a non-zero
                            STAMP_SHIFT, 100 first packets of new flows), 57 starts and
                            137 hits decided by the adaptive gap, 8 collisions judged by
                            GAP beyond it, 8 hits with ADAPT_EN clear beyond it,
                            SKEW_INFO read 9 times fresh, twice stale and once unreported
Bits of G                   each of bits 0 to 11 decisive on every lane, 10 to 26
                            decisions in all with the bit at 1 and 11 to 40 with it at 0
APB transfers               320 (94 reads, 88 of them compared, 226 writes)
==========================  ==============================================================

The test passed on the ``make synth`` netlist of the release 1.2 RTL
(664,552 cells) with 0 mismatches over 10,475 cycles (``make gate-block``).
The Icarus build took 88 s at 7.3 GB and the run 65 minutes at 2.7 GB
(largest process, in GB of 2^30 bytes as in section 2.6), and
``make gate-block-rtl`` passed on the same files in 18 minutes. A copy of
the netlist with the D input of ``gap_value_s3[0]`` in the lane 1 read of
``asl_gap`` tied low (a deliberate test fault, bit 0 of lane 1's G) was not
run to the batch for the bits of G, which starts at row 9,341. Both runs
were stopped for memory beside a detailed routing, at rows 2,500 and 7,500,
without a mismatch. A variant of the stimulus with that batch moved to just
after the init, which is not committed and lacks one case of the tile
reservation, passed on the RTL and failed on that copy at cycle 2,888, where
lane 1 made a congestion choice in place of a keep, with 27 mismatches by
row 3,000, when it was stopped. On the stimulus before the batch was added
(9,594 cycles, 19,164 decisions, passed on the same netlist), a copy of the
netlist in which the D input of ``gap_value_s3[4]`` in the lane 1 read of
``asl_gap`` is tied low (a deliberate test fault, bit 4 of lane 1's adaptive
gap G) failed with 8 mismatches, the first at cycle 8,756, where lane 1 made
a congestion choice in place of a keep, and none before the batch at
STAMP_SHIFT 1, whose G of 16 is the only one with bit 4 set. The figures of
the release 1.1 netlist below come from the earlier stimulus, without the
adaptive gap phase and with the version 1 shim.

The test passed on the ``make synth`` netlist of the release 1.1 RTL
(599,347 cells) with 0 mismatches over 6,198 cycles (``make gate-block``).
The Icarus build took 64 s at 6.9 GB and the run 22.6 minutes at 2.5 GB. A
copy of that netlist in which the D input of ``sel_multi_s12`` in tile 0 is
tied high (a deliberate test fault, so that every granted choice writes the
tie state, single minima included) failed with 259 mismatches, the first at
cycle 5,174 in the single-minimum phase, and none before it. The stimulus
before that phase, with every congestion choice a tie, passed on the same
netlist over 5,364 cycles, where a copy with the D input of
``chg_weight_s12[22]`` (bit 2 of uplink 5's weight in the delay-line stage
read by the tiles, 15 in the stimulus) tied low failed at cycle 4,431 with
258 mismatches. The earlier stimulus, without the weighted phases, passed
on the release 1.0 netlist (562,539 cells) in 18 minutes, and on the
netlist before the member banks and the ``asl_csr`` clean-up (563,787
cells), where a copy with a tie-low cell on bit 5 of the uplink of lane 0
failed at cycle 2,007. Under a still earlier stimulus, whose groups used
only uplinks 1 to 21, that copy passed, so group 2 was moved to uplinks 41
to 48 and its ADMIN_DOWN step to ADMIN_HI. The random and directed tests of
``make test`` have not been run on the block netlist, because its Verilator
build takes hours here.

3.3 Unit netlists in the top-level test
---------------------------------------

The block netlist is too large for a Verilator build here, so the top-level
test runs on the layout netlists of the units instead.
``make gate-smoke-UNIT`` swaps the ``6_final.v`` that ``make pnr-UNIT`` leaves
under ``PNR_WORK`` into the full build at every instance of that unit, keeps
the other units in RTL, and runs the top-level smoke test with the reference
model checking every decision. ``make gate-smoke`` runs every unit that has a
netlist and lists the rest. The smoke test sends no fabric arrivals, so
``make gate-random-UNIT`` runs the random test on the same build. Neither
test writes a WEIGHT register, so ``make gate-weight-UNIT`` runs
``weight_random`` (seed 269) and ``weight_ties`` (seed 401) on the same
build as well, and passes only when both pass. ``weight_random`` writes
weight vectors and single fields under traffic, fields of 0 and partial
strobes included, and the model checks every decision while the test
recomputes every remap and replays the tie state. ``weight_ties`` commits
groups of weights up to 15, requires exact tie shares over whole turns, and
makes no remap.
``make gate-smoke-block`` builds the whole block netlist in Verilator and has
not been run.

The weight runs are given in the table below. The netlists are the routed
layouts of the release 1.1 RTL, ``asl_csr``, ``asl_sel`` with its tie tables
and the ``asl_chg_lane`` parent with its two ``asl_chg_bank`` parts as RTL,
and all gave the same counts.
``weight_random`` took 3,118 remaps (3,097 with W above the live count) and
109,481 ties (104,326 on an uplink of weight above 1) under 920 writes from
the traffic hook, 756 fields of 0 and 259 partial writes among them.

=======================  =================  =======  =========  ======  =====  ===============================
Netlist                  Test               Cycles   Decisions  Result  Run    Make target
=======================  =================  =======  =========  ======  =====  ===============================
``asl_csr``              ``weight_random``  125,659  408,011    pass    21 s   ``make gate-weight-csr``
``asl_csr``              ``weight_ties``    5,698    3,480      pass    1 s    ``make gate-weight-csr``
``asl_chg_lane`` parent  ``weight_random``  125,659  408,011    pass    21 s   ``make gate-weight-chg_lane``
``asl_chg_lane`` parent  ``weight_ties``    5,698    3,480      pass    1 s    ``make gate-weight-chg_lane``
``asl_sel``              ``weight_random``  125,659  408,011    pass    22 s   ``make gate-weight-sel``
``asl_sel``              ``weight_ties``    5,698    3,480      pass    1 s    ``make gate-weight-sel``
=======================  =================  =======  =========  ======  =====  ===============================

The Verilator build that these runs share with ``make gate-smoke-UNIT`` took
198 s for ``asl_csr`` and 256 s for ``asl_chg_lane`` at two jobs, and 184 s
for ``asl_sel`` at three, with 1.2, 1.3 and 1.4 GB in its largest process.

``make gate-weight-UNIT`` and ``make gate-random-UNIT`` were also run on
copies of the three routed netlists, each with one net of the weighted logic
tied low through a TIELO cell added to the copy. These are deliberate test
faults, applied by hand to copies of the netlists in a scratch folder given
as ``PNR_WORK``, and the layouts are unchanged. In ``asl_csr`` the fault is on the output buffer of the port, so
the WEIGHT register and its read-back keep the written value and only the
decisions can show it. The ``asl_chg_lane`` netlist stands in for all four
lanes, so each lane carries the fault. The ``asl_sel`` bit is the low bit
of the run count of group 20 in tile 0 (a tie-table entry holds the pointer
above the count). Its run count then never passes 1, and the pointer stays on a tied uplink
of weight 2 or more.

The fault runs are given in the table below, with the cycle of the first
mismatch that the model or the test's own check reported. The unchanged
``asl_sel`` netlist passed both weight tests in the same build folder
(``make gate-weight-sel``).

=======================  ================================  =============  =============  =============  ==================================================
Netlist copy             Net tied low                      weight_random  weight_ties    random         Make targets
=======================  ================================  =============  =============  =============  ==================================================
``asl_csr``              A of the buffer of port           fail at 6,725  fail at 2,849  pass           ``make gate-weight-csr gate-random-csr``
                         ``csr_weight[97]`` (bit 1 of the
                         weight of uplink 24)
``asl_chg_lane`` parent  D of ``u_wsum.chg_wsum_s11[3]``   fail at 5,665  pass           fail at 8,114  ``make gate-weight-chg_lane gate-random-chg_lane``
                         (bit 3 of the total weight W)
``asl_sel``              D of ``sel_entry_q[0]`` of        fail at 9,037  fail at 2,830  pass           ``make gate-weight-sel gate-random-sel``
                         ``g_entry[20]`` in
                         ``g_tile[0].u_tile/u_tie``
=======================  ================================  =============  =============  =============  ==================================================

``weight_ties`` makes no remap, so it does not see the total-weight fault.
The random test writes no WEIGHT register, so every weight stays 1, bit 1 of
every weight is 0 and the run count is 0 after every choice. Neither the
``asl_csr`` fault nor the ``asl_sel`` fault changes a decision there, and the
total-weight fault is caught because W is then the live count. One net was
tried in each unit, tied low only. The swap runs on every call and rewrites
``swap.sum`` only when a swapped file changes, so a run on an older netlist
after a run on a copy builds again (``make gate-weight-sel`` on the routed
netlist, then on the copy, then on the routed netlist again: pass, fail,
pass, with a build before each run).

``make gate-skew-UNIT`` runs the adaptive gap random test (``skew_random``,
seed 283) on the same build. It writes the skew registers under traffic,
sends stamps and reports, and flips stored window entry and result bits
through VPI, which reaches the RAM wrappers' arrays or, inside a unit
netlist, the macro models' arrays (``dv/gate/gate_errors.vlt``). The units
laid out on the release 1.2 RTL were run as given in the table below, each
with the smoke test (12,000 decisions), the random test (66,156 cycles,
204,263 decisions) and ``skew_random`` (155,021 cycles, 510,516 decisions,
54,863 stamps and about 6,070 skew reports sent, 9 window entry and 6 result
faults), all checked against the reference model.

========================  =========  ==================  ================================  ======================================================
Unit                      Instances  Layout cells        Result                            Make target
========================  =========  ==================  ================================  ======================================================
``asl_skew``              1          4,128 (8 macros)    smoke, random and skew pass       ``make gate-smoke-skew gate-random-skew gate-skew-skew``
``asl_gap``               1          45,240 (5 macros)   smoke, random and skew pass       ``make gate-smoke-gap gate-random-gap gate-skew-gap``
``asl_fbrx``              1          922                 smoke, random and skew pass       ``make gate-smoke-fbrx gate-random-fbrx gate-skew-fbrx``
``asl_age``               1          2,455               smoke, random and skew pass       ``make gate-smoke-age gate-random-age gate-skew-age``
``asl_lane``              4          9,180               smoke, random and skew pass       ``make gate-smoke-lane gate-random-lane gate-skew-lane``
``asl_fbtx_pick``         4          6,582               smoke, random and skew pass       ``make gate-smoke-fbtx_pick gate-random-fbtx_pick
                                                                                           gate-skew-fbtx_pick``
``asl_csr``               1          25,806              smoke, random and skew pass       ``make gate-smoke-csr gate-random-csr gate-skew-csr``
``asl_fbtx`` parent       1          37,021 (parts as    smoke, random and skew pass       ``make gate-smoke-fbtx gate-random-fbtx gate-skew-fbtx``
                                     RTL)
========================  =========  ==================  ================================  ======================================================

The ``asl_fbtx`` parent row was run on its layout after the post-route
repair, with its four ``asl_fbtx_pick`` instances as RTL, and the routed
netlist before the repair passed the same three tests. Its ``skew_random``
run used the test's later fault schedule, which places a fault of each kind
every 7,500 cycles on a quiet leaf (155,186 cycles, 510,970 decisions). A
copy of the repaired parent netlist with the D input of
``g_table.fbtx_stamp_q[0][2]`` tied low (a deliberate test fault, bit 2 of
lane 0's stamp in the pick pipeline) failed ``skew_random`` at cycle 4,513,
where lane 0's pick response carried a stamp that differed from the model's
in that bit, and 7,079 errors were counted by the end of the run (``make
gate-skew-fbtx`` with ``PNR_WORK`` naming the copy). The
``asl_ctb_tol`` parent, which holds the result slots, has no layout, so that
logic has been run at gate level only inside the block netlist (section
3.2). A copy of the routed ``asl_gap`` with the D input of
``gap_value_s3[2]`` in the lane 0 read tied low (a deliberate test fault,
bit 2 of lane 0's G) failed the adaptive gap random test on the swapped
build (``make gate-skew-gap`` with ``PNR_WORK`` naming the copy) at cycle
4,813, where lane 0 started a new flowlet on a flow that the model kept, and
229,509 errors were counted by the end of the run.

Verilator does not take the UDP tables of the platform's models, so
``dv/gate/liberty_models.py`` writes cell models from the Liberty functions at
build time. ``dv/gate/gate_swap.py`` declares the unit's parameters on the
netlist at the values of its run, so an instance with other values stops the
build. It leaves out the bound checkers of the swapped module only, and for
``asl_sel`` and ``asl_chg_lane`` those of their submodules as well, so at gate
level only the model compare checks them. Verilator starts every flop at a
random value rather than unknown, so unknown-state faults in a swapped unit
are caught only by the Icarus reset checks of section 3.1. The to-leaf banks
set VALUE_W to 3, so an ``asl_ctb_arrival`` netlist replaces the eight
from-leaf banks only. The generated C++ is compiled at -O1, because at
Verilator's default -Os the largest class files of the block had not compiled
after 20 minutes.

The results are given in the table below (smoke seed 11 with 12,000
decisions, random seed 23). The ``asl_csr`` row was run on its layout of
the release 1.1 RTL, with the WEIGHT registers, and the
``asl_sel`` row on its layout of the release 1.1 RTL, with the tie tables.
The ``asl_lane`` and ``asl_flt`` rows were run on the layouts of the release
1.0 RTL (``asl_flt`` before its post-route hold repair and its write buffer
change), and the ``asl_fbtx_pick`` row on an earlier layout, before release 1.2,
under the port delays from the ``asl_fbtx`` parent (random test with
204,019 decisions), the ``asl_hash``, ``asl_fbrx`` and ``asl_age`` rows on
layouts from before release 1.2 (the table above gives the release 1.2
layouts of ``asl_fbrx`` and ``asl_age``, and that of ``asl_hash`` in
section 2.6 has 13,024 cells), and the others on the layouts of section 2.6.

========================  =========  ==================  ======================  ================================================================
Unit                      Instances  Layout cells        Result                  Make target
========================  =========  ==================  ======================  ================================================================
``asl_hash``              1          13,363              smoke pass              ``make gate-smoke-hash``
``asl_fbrx``              1          884                 smoke pass              ``make gate-smoke-fbrx``
``asl_age``               1          1,613               smoke pass              ``make gate-smoke-age``
``asl_lane``              4          8,289               smoke and random pass   ``make gate-smoke-lane gate-random-lane``
``asl_fbtx_pick``         4          6,693               smoke and random pass   ``make gate-smoke-fbtx_pick gate-random-fbtx_pick``
``asl_ctb_queue``         64         1,066               smoke pass              ``make gate-smoke-ctb_queue``
``asl_sel``               1          41,475              smoke and random pass   ``make gate-smoke-sel gate-random-sel``
``asl_csr``               1          20,808              smoke and random pass   ``make gate-smoke-csr gate-random-csr``
``asl_chg_lane``          4          21,739 (2 banks     smoke and random pass   ``make gate-smoke-chg_lane gate-random-chg_lane``
                                     as RTL)
``asl_dre``               1          22,113              smoke and random pass   ``make gate-smoke-dre gate-random-dre``
``asl_flt``               4          25,756 (8 macros)   smoke and random pass   ``make gate-smoke-flt gate-random-flt``
``asl_ctb_scrub_bank``    8          4,874               smoke and random pass   ``make gate-smoke-ctb_scrub_bank gate-random-ctb_scrub_bank``
========================  =========  ==================  ======================  ================================================================

The cell counts other than that of ``asl_csr`` were read from the
``swap.txt`` of each build, which also counts the lines of the parameter
check that ``dv/gate/gate_swap.py`` adds, so they are higher than the
layout's standard cells (by 6 for ``asl_csr``, whose count here is that of
its layout).

The ``asl_ctb_queue`` row was run on the earlier queue part. That part now
sits inside the arrival bank, where the swap no longer reaches it, so
``make gate-smoke`` no longer lists it. The random test has not been run on
an ``asl_hash`` netlist, and the smoke test only on its earlier layout.
``asl_chg_lane`` was run on its synthesis netlist before
the lane was split into banks (4 instances, 14,424 cells and eight macros,
copied as ``6_final.v`` into a scratch folder given as ``PNR_WORK``) and
passed the smoke test and the random test. That run checks the synthesized
logic and the macro models, not a layout. The ``asl_chg_lane`` row is the routed parent
of the release 1.1 RTL after its post-route repair, in which the two banks
are instances of the ``asl_chg_bank`` RTL, so the bank layout itself and the
``asl_fbtx`` parent of earlier releases, whose parts are macros in it, have not been run in the
top-level test.

4 Power
=======

4.1 Method
----------

``make power`` runs the T3 test on the RTL at 10% and 100% load and prints
the OpenSTA power of the block netlist (``NETLIST``, by default the output of
``make synth``) for both loads side by side. Load is the share of lane cycles
that carry a descriptor (``+load=10``), and transmit events and feedback
arrivals come in those cycles only. A SAIF trace covers the 29,991 cycles
from the counter clear after init and warm-up to the last loaded cycle,
sampled once a cycle.

Synthesis renames the register output nets but keeps the name of each
register bit in its flop instance. ``syn/power_map.py`` therefore writes the
activity of each bit onto its flop's output pin, that of each RAM wrapper's
ports onto its macro's pins, and that of the block's ports onto the top-level
ports. OpenSTA reads the result with ``read_saif`` at the typical corner and
propagates activity from those pins through the logic between them. The clock
is ideal and the netlist is unplaced, so switching power counts pin
capacitance only.

4.2 Results
-----------

The figures below were measured on the netlist of ``make synth`` of the
release 1.2 RTL (664,552 cells, section 1.1), with the activity of that RTL.
On the release 1.1 netlist (599,347 cells) the totals were 461 mW at 10% load
and 488 mW at 100% load, and on the release 1.0 netlist (562,539 cells) 460 mW
and 489 mW. The T3 test writes no WEIGHT register and leaves CTRL.SKEW_EN and
CTRL.ADAPT_EN clear, so the weight delay line, the tie tables, ``asl_skew``
and ``asl_gap`` see only their reset values, the tie-state writes of the
congestion choices and the decision stamps.

The T3 power is given in the table below (OpenSTA, TT corner, unplaced).

=====================================================================  ============================  ============================  =================================
Figure                                                                 10% load                      100% load                     Make target
=====================================================================  ============================  ============================  =================================
Total mW (internal / switching / leakage)                              487 (448 / 2.54 / 36.7)       514 (466 / 11.4 / 36.7)       ``make power``
Sequential / combinational / clock mW                                  16.6 / 5.46 / 0.132           21.1 / 27.5 / 0.147           ``make power``
285 RAM macros mW (internal / switching / leakage)                     465 (428 / 0 / 36.8)          465 (429 / 0 / 36.8)          ``make power``
Register bits with activity from the RTL                               55,161 of 57,762 (95.5%)      same                          ``make power``
Pins annotated (flop outputs, ports, 68,096 macro pins)                124,587 of 2,474,102 (5.0%),  same                          ``make power``
                                                                       the rest propagated
T3 row reads / flowlet writes per packet / selector use                0.0500 / 0.9932 / 1.00%       0.0500 / 0.2387 / 10.00%      ``make test-top_t3_load10_full``,
                                                                                                                                   ``make test-top_t3_full``
=====================================================================  ============================  ============================  =================================

The RAM macros take 465 mW at both loads, because the platform's stand-in
Liberty views charge the clock pin's internal power in every cycle whatever
the chip enable does. Their enables therefore do not show in the figure.

The 2,601 register bits without RTL activity take the activity that OpenSTA
propagates to them. On an earlier netlist they were the ``asl_fbtx`` tables
(two-dimensional and flattened arrays that the mapper does not follow, idle
in T3, which sends no pick requests), 128 sweeper state bits that synthesis
re-encoded and three bits of ``chg_win_state_q``. The release 1.1 netlist
had 2,333 such bits. The 268 more of the release 1.2 netlist have not been
listed, and the sets have not been compared bit by bit. The mapping of
vector bit offsets from the RTL trace onto the netlist has not been checked
against a gate-level simulation.
