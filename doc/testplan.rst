===============================
Asansol-LB top-level test plan
===============================

1 Testbench
===========

The top-level testbench drives ``asl_top`` through Verilator from C++. One
binary is built for each shipped build (``rtl/asl_full.f``,
``rtl/asl_hash_flowlet.f`` and ``rtl/asl_hash_only.f``) with the bound
checkers of ``dv/sva`` compiled in, and the test is chosen with ``+test=``.

Every test starts from random initial state (``+verilator+rand+reset+2``)
with a fixed seed. A failed bound assertion ends the test with the cycle
number in the log, and a cycle watchdog ends any test that runs past two
million cycles. A test passes only when its last line starts with
``TEST PASS``.

1.1 Reference model
-------------------

The transaction-level model in ``dv/model`` is written from the interface
specification alone. It is stepped once per cycle with the inputs that the
testbench sampled at the closing edge, and it returns the decisions and pick
responses expected in each later cycle together with the expected result of
any APB access. Register writes take effect from the cycle after their access
phase, as the specification states.

The model computes both hashes with zlib's ``crc32`` and processes the
descriptors of each lane one at a time in cycle order. Freshness uses true,
unwrapped time in quanta, which equals the wrapped comparison as long as the
sweeper keeps its visit interval.

1.2 Checks
----------

The checks below run on every cycle of every test.

=====================  ======================================================
Check                  Rule
=====================  ======================================================
decision               valid, uplink and kind equal the model in every cycle
latency                a decision is valid exactly 16 cycles after its
                       descriptor, counted without the model
snapshot               no decision names an uplink that was down, or
                       ADMIN_DOWN, in cycle t+7
reorder                two packets of one flow less than the gap apart take
                       one path unless that path went down, a flush or a
                       commit of the group came between, or the first was a
                       remap and some status changed
member loss            a flow on its live slot member keeps it while it
                       takes the hash path
pick response          valid and shim word equal the model
pick_ready             high in every cycle out of reset
APB                    PSLVERR and every read field that the model predicts
reset                  valid outputs, PREADY, ``pick_ready`` and ``irq`` low
                       in reset and the two cycles after release
counters               read at the end of every test and compared where the
                       model predicts them
=====================  ======================================================

The reorder and member-loss checks work on the design's own outputs, so they
stay meaningful after a first mismatch with the model.

2 Tests
=======

Each test runs on the builds listed and is added to ``make test`` as
``test-top_<test>_<build>``. The tests are listed in the table below.

===============  ===================  =========================================
Test             Builds               Stimulus
===============  ===================  =========================================
smoke            all                  ID and BUILD reads, four groups written
                                      through WIN_ADDR and WIN_DATA and
                                      committed, the init awaited, then 3,000
                                      cycles of traffic on all lanes with picks
random           all                  60,000 cycles at 85% load and 90%
                                      continuation with slot edits and commits,
                                      disables, ADMIN_DOWN writes, uplink
                                      flaps, gap changes downward, a flush with
                                      new seeds, counter clears, refused and
                                      out-of-range writes, transmit events,
                                      arrivals with good and bad versions,
                                      picks, and an uncommitted group
reset            all                  five resets, four of them asserted
                                      between edges under traffic. Descriptors,
                                      events, arrivals and picks are driven in
                                      reset, and a descriptor and an APB
                                      access are placed in cycle 0
burst            full, hash_flowlet   bursts of 2 to 16 packets of a new flow
                                      at every spacing of 0 to 14 idle cycles
                                      with equal metrics, then the path of a
                                      primed flow pulsed low for 1, 2 and 8
                                      cycles at offsets -12 to 26 against a
                                      burst of eight packets
commit_traffic   all                  30 commits (whole groups and single
                                      slots) under full load, then an uplink
                                      falling at 32 offsets and an ADMIN_DOWN
                                      bit set at 16 offsets, each measured
                                      against the 8-cycle bound (T4)
t1               full                 20,000 cycles of a new flow on every lane
                                      in every cycle with transmit events and
                                      arrivals. The decision rate, congestion
                                      decisions and tile overflows are printed
gap_edge         full, hash_flowlet   pairs of packets of one flow spaced from
                                      gap - 1 to gap + 1 quanta at every phase
                                      of the quantum, at 64 ns with gap 4 and
                                      at 1.024 us with gap 10 (DR9)
wrap             full                 quantum 64 ns and gap 3072 under 90%
                                      load, with 64 flows idle for about one
                                      timestamp wrap (DR8)
===============  ===================  =========================================

A test is added by writing a function in ``dv/tb/tb_tests.cpp``, naming it in
the table of ``dv/tb/tb_main.cpp``, and adding one ``TB_TEST`` line to
``dv/tb/tb.mk`` with its builds, time-out and seed.

3 Cover points
==============

The cover points below are counted from the test logs (the ``stats`` line and
the counters printed at the end). They are not yet collected as functional
coverage.

=============================  ============================================
Cover point                    Test
=============================  ============================================
every decision kind            random, t1
hit, start and collision       random, burst
dependent descriptor           burst
tile overflow                  t1, random
commit under traffic           commit_traffic, random
disable and recommit           random
post-init window               smoke, random
flush refused while busy       random
seeds changed at a flush       random
from-leaf queue merge          random, t1
bad shim version               random, reset
uplink flap inside a burst     burst
status and ADMIN_DOWN falls    commit_traffic
reset under traffic            reset
access in cycle 0              reset
=============================  ============================================

4 Model decisions
=================

Where the interface specification leaves a point open, the model takes the
reading in the table below.

=============================  ================================================
Point                          Reading in the model
=============================  ================================================
class counters                 STARTS, HITS and COLLISIONS count only
                               descriptors of a committed group
INHERITED                      counts starts that install the hash path
ROW_READS and TILE_USE         one each per granted tile request
uncommitted group              its member vector is empty for the tile and the
                               class
age tick                       in cycle c when ``A(c) >> 26`` differs from
                               cycle c-1, and arrival writes take the epoch
                               of the cycle they enter the queue
column queues                  one per leaf bank and column (64 in each copy)
pick response                  feedback tag and metric bits are zero
init in the hash-only build    seeds are loaded at every init as in the other
                               builds
=============================  ================================================

5 Not yet covered
=================

The items below are not modelled or not tested at the top level.

* Registers of removed units in reduced builds are not compared (LEAF_ID,
  DRE, SPEED and AGE_PERIOD without ``ASL_CONG``, GAP and QUANTUM and the
  STATUS flags in the hash-only build), because the specification does not
  name which registers belong to a removed unit.
* FLT_WRITES, SWEEP_OVR and SCRUB_OVR are printed and not compared. The
  model has no sweeper or scrub engine.
* COMMIT_STAT.busy, COMMITS and GROUP_VALID are compared only after a read has
  shown busy clear, because the commit duration is not specified.
* The ``irq`` pin is checked only in reset. IRQ_STATUS bits are compared 40
  cycles after their last event.
* Parity errors and write-buffer drops cannot be caused from the ports, so
  FLT_PERR, CTB_PERR and WB_DROP are only checked to stay zero.
* The design review cases DR4 and DR5 (to-leaf table and change bits) wait
  for that table. DR8 (an idle time longer than the wrap at the largest gap)
  and DR9 (spacings around the gap) are covered by the wrap and gap_edge
  tests at one seed each. DR10 and DR11 are exercised by random traffic but
  have no directed test.
* The spine and remote-leaf fabric model and the T2 and T3 figures are not
  built yet.
