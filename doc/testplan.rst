===============================
Asansol-LB top-level test plan
===============================

1 Testbench
===========

The top-level testbench drives ``asl_top`` through Verilator from C++. One
binary is built for each shipped build (``rtl/asl_full.f``,
``rtl/asl_hash_flowlet.f`` and ``rtl/asl_hash_only.f``) with the bound
checkers of ``dv/sva`` compiled in, and the test is chosen with ``+test=``.
The binaries are built with VPI access, through which the error tests flip
bits of the RAM arrays.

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
descriptors of each lane one at a time in cycle order. The age of an entry,
which decides its freshness and whether a hit rewrites its timestamp, is
taken from the 12-bit timestamp modulo 4096, as the entries hold it, so an
entry that the sweeper did not clear in time reads fresh again after the
wrap.

Each lane's write buffer is modelled slot by slot as section 5.10 of the
specification gives it: the lookup in cycle t+3, the push in t+16 with its
merge, slot choice or drop, the two drains a cycle in slot order, and the
clear of an init. A descriptor takes its entry from an older descriptor in
flight, from the write pushed in its lookup cycle, or from what its lookup
found in a slot or the bank, in that order. A dropped write therefore never
reaches the later lookups of its entry, and WB_DROP and its interrupt bit are
predicted exactly, with the drop counted in cycle t+17. FLT_PERR counts only
lookups that read the bank.

The cover and mark rules of section 5.11 are modelled per lane. The slots
held at the start of cycle t+7 and the tracked descriptors of cycles t-9 to
t-1 decide whether a descriptor is covered, and each dropped write sets the
bit of its index bits [10:3] in the current mark vector from the next cycle.
A dropped hit write also sets the run bit of its run key and the key's run
time. The run state is kept per cycle, so the fallback reads it as it stood
in cycle t+5, and run ages are true differences of unwrapped timestamps.
The two vectors roll over after the lookups and the sweeper of the cycle have
tested them. A start that is not covered or whose index is marked in cycle
t+3 is classified again by the run of its entry's key, with the run age
against G and GAP, and requests no tile. The reserve levels of section 6.4
are modelled per lane. The trace of
each decision names the slot count, the older descriptors, and whether the
descriptor was covered, marked and classified again.

Each lane's sweeper is modelled engine by engine as section 5.8 of the
specification gives it. The engine of a bank reads its next row in a cycle
in which no lookup, drain or clear uses the bank, tests the entry in the next
cycle against the timestamp and gap of that cycle, and writes it back with
the valid bit clear in the first free cycle after, unless a tracked
descriptor of cycles c-15 to c-4, the push of cycle c, a waiting slot or a
drain since the read holds the index. A pass restarts with the clear and
when all eight engines are done, counts the timestamp changes since its
start, and is counted once in SWEEP_OVR in the cycle after the count first
exceeds the pass limit L = (4095 - A) / 2, where the clear age A is the
larger of GAP and 2047. An entry is expired when it is older than A.
FLT_WRITES adds the drains, the sweep writes and
eight a cycle of the clear for each lane, counted in the cycle after the
write, so the drain cycles of the write buffer are now checked through it.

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
                       ADMIN_DOWN, in cycle t+7. ADMIN_DOWN writes are
                       followed byte by byte as their strobes select
reorder                two packets of one flow less than the gap apart take
                       one path unless that path went down, a flush or a
                       commit of the group came between, the first was a
                       remap that no entry holds (not tracked, or a
                       collision) and the status or a weight changed, or
                       the gap was raised
                       between them when the idle time had already reached
                       the old gap (specification section 5.5). A dropped
                       write of the flow is no excuse. The gap is
                       counted in the quantum in force in the cycle of the
                       later descriptor
member loss            a flow on its live slot member keeps it while it
                       takes the hash path
pick response          valid and shim word equal the model, feedback pair
                       included
pick_ready             equals the model's rank rule in every cycle, with the
                       requests of that cycle
APB                    PSLVERR and every read field that the model predicts
reset                  valid outputs, PREADY, ``pick_ready`` and ``irq`` low
                       in reset and the three cycles after release
counters               read at the end of every test and compared where the
                       model predicts them. FLT_WRITES is compared on every
                       read against the values after cycles t-4 to t, where
                       t is the cycle in which the read takes its data
                       (section 4)
=====================  ======================================================

The reorder and member-loss checks work on the design's own outputs, so they
stay meaningful after a first mismatch with the model.

2 Tests
=======

The top-level tests, the unit tests and the formal runs are described in
this section, together with the coverage flow.

2.1 Top-level tests
-------------------

Each test runs on the builds listed and is added to ``make test`` as
``test-top_<test>_<build>``. The tests are listed in the table below.

=====================  ===================  =========================================
Test                   Builds               Stimulus
=====================  ===================  =========================================
smoke                  all                  ID and BUILD reads, four groups written
                                            through WIN_ADDR and WIN_DATA and
                                            committed, the init awaited, then 3,000
                                            cycles of traffic on all lanes with picks
random                 all                  60,000 cycles at 85% load and 90%
                                            continuation with slot edits and commits,
                                            disables, ADMIN_DOWN writes, uplink
                                            flaps, gap changes downward, a flush with
                                            new seeds, counter clears, refused and
                                            out-of-range writes, transmit events,
                                            arrivals with good and bad versions,
                                            picks held until pick_ready with bursts
                                            of arrivals and picks on one to-leaf
                                            entry, four lanes on one leaf, and an
                                            uncommitted group
reset                  all                  five resets, four of them asserted
                                            between edges under traffic. Descriptors,
                                            events, arrivals and picks are driven in
                                            reset, and a descriptor and an APB
                                            access are placed in cycle 0
burst                  full, hash_flowlet   bursts of 2 to 16 packets of a new flow
                                            at every spacing of 0 to 14 idle cycles
                                            with equal metrics, then the path of a
                                            primed flow pulsed low for 1, 2 and 8
                                            cycles at offsets -12 to 26 against a
                                            burst of eight packets
commit_traffic         all                  30 commits (whole groups and single
                                            slots) under full load, then an uplink
                                            falling at 32 offsets and an ADMIN_DOWN
                                            bit set at 16 offsets, each measured
                                            against the 8-cycle bound (T4)
t1                     full                 20,000 cycles of a new flow on every lane
                                            in every cycle with transmit events and
                                            arrivals. The decision rate, congestion
                                            decisions and tile overflows are printed
gap_edge               full, hash_flowlet   pairs of packets of one flow spaced from
                                            gap - 1 to gap + 3 quanta at every phase
                                            of the quantum, at 64 ns with gap 4 and
                                            at 1.024 us with gap 10, so that the
                                            second packet finds ages on both sides of
                                            the fresh limit gap + 1 (DR9)
wrap                   full                 quantum 64 ns and gap 3072 under 90%
                                            load, with 64 flows idle for about one
                                            timestamp wrap (DR8)
review_cases           full, hash_flowlet   the cases R2.1 to R2.5 of the second
                                            design review are driven with flows that
                                            share an index or H0[30:0] and with
                                            uplinks taken down around them, and case
                                            R2.1 is repeated at every spacing of 1 to
                                            9 cycles, each decision and the class
                                            counters being checked directly
idle_wrap              full, hash_flowlet   16 flows on all lanes are left idle for
                                            one timestamp wrap and 40 to 1,548 more
                                            quanta at 64 ns and gap 3072, under new
                                            flows on every lane in every cycle, and
                                            each must start afresh on return while
                                            SWEEP_OVR stays zero (DR8)
gap_phase              full, hash_flowlet   at 64 ns with gap 3 and at 1.024 us with
                                            gap 10, flows start just before and as an
                                            init ends and on both sides of the
                                            post-init window clear, STATUS is read in
                                            those cycles, and pairs of packets spaced
                                            gap - 1 to gap + 2 quanta, give or take
                                            two cycles, so that ages reach gap + 3
                                            (and 9.3 us), are sent at 16 phases. The
                                            second packet must keep the path exactly
                                            when it finds the entry at most gap
                                            quanta old (DR9)
class_edge             full, hash_flowlet   at 64 ns quanta and GAP 6, one flow sends
                                            five hits that find its entry 0, 1, 2, 1
                                            and 2 quanta old. Each must keep the
                                            start's path, and FLT_WRITES, read after
                                            each, must grow for every hit but the one
                                            at age 0. At GAP 6, and at GAP 3072 after
                                            a flush, a flow back at age G must hit
                                            and write, one back at G + 1 must start,
                                            a flow of another tag on a held entry at
                                            GAP must collide and leave the owner its
                                            path, and one at GAP + 1 must start and
                                            take the entry over, with STARTS, HITS
                                            and COLLISIONS checked. At GAP 3072 (A =
                                            3072, from section 5.8 and not from the
                                            model) two entries of lane 3 are timed
                                            from the model's engine to be visited at
                                            ages 3072 and 3073. The first must stay
                                            valid and the second must be cleared,
                                            with one count in FLT_WRITES
seed_flush             full, hash_flowlet   new seeds and a new quantum are written
                                            under full traffic of 192 flows, every
                                            decision is checked against the slot
                                            member under the seeds of its init, the
                                            flows that move at the flush must be
                                            those whose slot member changed, and a
                                            flush during the init must be refused
                                            (DR10)
shadow_flush           all                  the member shadow of a group is read back
                                            after a flush, and a one-slot edit is
                                            committed under traffic, which must move
                                            only the flows of that slot, the tracked
                                            ones at their next flowlet (DR11)
member_loss            all                  uplinks 2 and then 1 of a four-member
                                            group go down and recover under periodic
                                            traffic of 43 flows, every decision is
                                            checked against its expected path, and a
                                            colliding flow must take the listed move
                                            through uplinks 2, 3, 4 and 2, while in
                                            the flowlet builds a tracked flow stays
                                            on uplink 3 (DR3)
collision_inherited    full, hash_flowlet   a flow collides with another flow's fresh
                                            entry, installs its hash path inherited
                                            once that entry is stale and keeps it,
                                            and STARTS, HITS, COLLISIONS, INHERITED
                                            and CONG must grow by the expected counts
bank_conflict          full, hash_flowlet   bursts of 2 to 64 packets on all lanes,
                                            with the flows of each lane hashed to one
                                            bank, at gap 2000, where every flow must
                                            keep the path of its first packet and
                                            FLT_PERR must stay zero
cong_cases             full                 feedback arrivals set remote metrics for
                                            tags inside and outside a group, and
                                            single, paired and fourfold starts in one
                                            cycle, two of them to leaves of one leaf
                                            bank, and ties of equal metrics are
                                            checked against the tile arbitration, the
                                            tile choice and TILE_OVF (DR6)
t3                     full                 four flows a lane in turn at full rate
                                            and exactly one new flow in 20
                                            descriptors of each lane, transmit events
                                            and feedback arrivals. The counters are
                                            cleared after a warm-up of A + L + 1
                                            quanta of the workload (3,072 quanta at
                                            the GAP reset value of 16), by which time
                                            the sweeper clears ended flows as fast as
                                            the workload ends them, and the figures
                                            are counted over the next 30,000 cycles.
                                            Row reads and flowlet writes per packet
                                            must be at most 0.08 and 0.25 and
                                            selector use at most 10% of cycles, the
                                            T3 targets, compared in whole counts
                                            without a tolerance. They are printed
                                            with the continuation, the tile cycles
                                            per start and the shares of descriptor
                                            and sweep writes in FLT_WRITES, and
                                            TILE_USE and ROW_READS must equal the
                                            starts granted by the model (DR12, R3.3)
t3_load10              full                 the t3 workload with descriptors on 10% of
                                            lane cycles (+load=10), transmit events and
                                            feedback arrivals in those cycles only,
                                            with the same checks except the T3
                                            targets. The targets apply to the
                                            full-rate workload, so the figures are
                                            printed against them and not judged, and
                                            the log says so. Its activity and that
                                            of t3 give the power figures
t2                     full, hash_only      the fabric model of 8 spines and 48
                                            remote leaves, with uplink 13 at 40%
                                            capacity, carries flows of bounded Pareto
                                            size at 70% load, and the max/mean
                                            normalized uplink utilization is printed
                                            against the T2 target in the full build
                                            and as a comparison figure in the
                                            hash-only build
t2_speed400            full                 the traffic of t2 with the SPEED code of
                                            the 40% uplink rounded up to 400G, whose
                                            figure is printed as a variant
flt_parity             full, hash_flowlet   in 16 rounds a bit of a quiet flow's
                                            flowlet entry is flipped through VPI
                                            under 70% load, and the flow's next
                                            packet must start, count once in FLT_PERR
                                            and raise IRQ_STATUS and the ``irq`` pin,
                                            and the entry rewritten by that start
                                            must then be kept
ctb_parity             full                 from-leaf entries of one leaf holding
                                            metric 7 are flipped in both copies, in
                                            copy 1 only and ahead of scrub passes
                                            over at least 17 epochs (AGE_PERIOD
                                            written as 1, which stores 2),
                                            and starts to that leaf must choose an
                                            uplink flipped in both copies, count each
                                            row read of a flipped entry in CTB_PERR
                                            and raise the interrupt, while an arrival
                                            must clear the error and scrub passes
                                            must leave it
irq                    full, hash_flowlet   the ``irq`` pin is checked cycle by cycle
                                            against IRQ_STATUS and IRQ_ENABLE of the
                                            cycle before through enable writes,
                                            partial strobes and W1C, INIT_DONE after
                                            a flush, COMMIT_DONE after commits and a
                                            disable, SHIM_BAD after bad versions, and
                                            a W1C in, before and after the cycle of a
                                            set
tol_parity             full                 to-leaf entries holding a change are
                                            flipped at every bit, a pick that takes
                                            one must answer with feedback 0, count in
                                            TL_PERR and raise the interrupt, and an
                                            arrival must rewrite it. Pick pointers
                                            are flipped and the next refresh must
                                            take the flipped value
pick_dr5               full                 an arrival to the picked entry at every
                                            offset of -1 to 5 cycles after the pick,
                                            followed by picks of the leaf in every
                                            cycle or by one later pick, whose next
                                            report of the entry must carry the new
                                            value, with PICK_CHANGED grown by two
                                            (DR5)
pick_queued            full                 four arrivals to one column macro in one
                                            cycle, the entry under test at each queue
                                            position, and a pick of its leaf at every
                                            cycle of -3 to 5 from them, after which
                                            the queued change must still be reported
                                            (R2.6)
pick_queue_fill        full                 four new writes a cycle to one column
                                            macro for 24 cycles, some merging in the
                                            cycle, with TL_DROP checked against a
                                            queue of four and the interrupt, then the
                                            rows read back and picks whose clears
                                            hold the queue
pick_four              full                 four lanes picking one leaf in one cycle
                                            and one or five cycles later, with 0 to 9
                                            changed entries and the pointer at 0 to 3
                                            or at the wrap, each tag and metric
                                            checked from the changed set, then two
                                            leaves of one bank on all lanes
pick_init              full                 picks of one leaf in every cycle across a
                                            flush, where reads in F+8 to F+135 must
                                            answer with feedback 0 and later picks
                                            refresh tags 0, 1, 2 and onward, while
                                            arrivals inside the clear window are
                                            discarded
pick_refresh           full                 in 12 rounds, changed picks clear 4 to
                                            16 entries of two leaves in every bank,
                                            with odd and even metrics, by one lane
                                            a leaf in every cycle, four lanes on one
                                            leaf, two leaves of one bank in turn and
                                            a random mix. Refresh picks then take
                                            every entry of those rows again, after
                                            a pause or straight on. Each refresh
                                            accepted four or more cycles after the
                                            clearing pick must answer with feedback
                                            1 and the model's tag and metric,
                                            TL_PERR and IRQ_STATUS.TL_PERR must stay
                                            clear, the ``irq`` pin must follow the
                                            model, and PICK_CHANGED and
                                            PICK_REFRESH must grow by the picks of
                                            each kind
pick_reset             full                 four trials, the first from the power-up
                                            contents drawn by the seed and the others
                                            from random words written to the to-leaf
                                            entry and pointer arrays through VPI
                                            before reset, which must read mostly
                                            nonzero. Each lane picks a leaf of its
                                            own bank in cycles 0 to 6, and all 28
                                            responses must have kind none and payload
                                            0, with PICKS 28, PICK_CHANGED,
                                            PICK_REFRESH, TL_PERR and SKEW_PERR 0 and
                                            both interrupt bits clear. Picks reading
                                            in cycles 135, 136 and 137 must answer
                                            kind none, then refresh tags 0 and 1.
                                            Also run from seeds 223 and 227
                                            (``test-top_pick_reset_s<seed>_full``)
irq_clear_late         full                 SHIM_BAD, GAP_DROP (eight reports of
                                            different leaves in two cycles),
                                            SKEW_PERR (a flipped window entry) and
                                            SKEW_LOST (two results of one bank held
                                            back by pointer writes) are each set with
                                            only their bit enabled, and a W1C whose
                                            access phase ends in W must bring ``irq``
                                            low from W+2, also against the model.
                                            The ``irq`` rise after each event cycle
                                            is printed. GAP_DROP sets planned from
                                            that rise to be held from W, W+1 and W+2
                                            must be cleared, win over the clear, and
                                            return after one low cycle
cov_regs               all                  every word offset below 0x200 is read,
                                            writable fields are written with every
                                            strobe pattern, read-only registers and
                                            out-of-range values are written,
                                            commands and commits are sent while busy,
                                            and each quantum from 6 to 12 and three
                                            clock periods are used under traffic.
                                            VERSION must read 0x00010002 and refuse
                                            a write, and AGE_PERIOD fields of 1
                                            after the strobe merge (a full write of
                                            1, and 0x0101 with its high byte then
                                            cleared) must read back 2 in the full
                                            build
cov_points             all                  one scenario for each cover point of
                                            section 3 under 90% load, each scenario
                                            counting itself in a ``cover`` line of
                                            the log
cov_reg_edges          full, hash_only      reads and writes at unaligned addresses,
                                            which the specification makes unmapped,
                                            and CTRL written and read in a build
                                            without congestion
commit_elephant        all                  16 commits of a group while each lane
                                            sends one flow of another group in every
                                            cycle with its slot in one member macro,
                                            and then two flows in two macros.
                                            With N = 1 and 2 cycles between free
                                            cycles of a macro, COMMIT_STAT is read on
                                            the parity that reaches cycle C+N+9, busy
                                            must be set up to C+N+8 and clear from
                                            C+N+9, COMMIT_WAIT must grow by N-1, and
                                            new flows of the group follow each
                                            commit (R3.1)
scrub_saturate         full                 at AGE_PERIOD 2, metric 7 is left on
                                            seven uplinks of one leaf in leaf bank 5
                                            and column 2, and arrivals then write
                                            other entries of that column in every
                                            cycle for 26 epochs under new flows to
                                            the leaf. Every choice is checked by the
                                            model, the choices at ages 16 to 23
                                            epochs must rotate over the column, and
                                            SCRUB_OVR must stay zero (R3.2)
remote_read_cycle      full                 single starts to a group of uplinks 20
                                            and 40, each with a from-leaf update to
                                            its leaf whose macro write lands in
                                            cycle t+5 to t+11, once directly and
                                            once behind a scrub cycle, with an
                                            epoch advance in cycle t+5 to t+11
                                            (AGE_PERIOD written as 1, so every
                                            second age tick, counted from an
                                            advance seen in the model), and a start
                                            in the last cycle
                                            before an init. Each choice must show
                                            whether the row read of cycle t+9 saw
                                            the event, as worked out from the
                                            write, scrub, tick and init rules
                                            without the model, and the plan must
                                            give other choices for a read in t+8
                                            or t+10 (T1 to T4)
bound_drops            full                 72 trials fill a from-leaf or to-leaf
                                            column queue, or both, so that drops
                                            fall in planned cycles at every phase
                                            of the scrub cycle, some with a pick
                                            clear holding the to-leaf queue.
                                            CTB_DROP and TL_DROP read taking
                                            their data four cycles after the last
                                            drop must show it, and every read lies
                                            between the model's counts after its
                                            data cycle less four and after its
                                            data cycle. IRQ_STATUS is read -1 to
                                            8 cycles from the first drop, ``irq``
                                            must follow each read in the next
                                            cycle and stay low up to the cycle
                                            after the first drop. Seven more
                                            trials fill both queues in cycles 6
                                            to 9 and 135 to 137 of a flush's
                                            init, where discarded writes must not
                                            count. Last, a drop bit already set is
                                            cleared by W1C one cycle before, in
                                            and after the cycle that sets it
                                            again, taken from the ``irq`` rise,
                                            and the set must win
bound_flowlet          full, hash_flowlet   every lane carries a descriptor in
                                            every cycle while flows left idle past
                                            the clear age return, and one flow, or
                                            two flows of one index, send packets
                                            1 to 20 cycles apart on one lane and
                                            alternating across lanes, with probe
                                            members taken down now and then. In
                                            one window per distance a quantum
                                            lasts one cycle and the gap equals the
                                            distance, and in each window a flow of
                                            another tag collides at age GAP + 1,
                                            whose write keeps the timestamp, so a
                                            packet of either flow one cycle later
                                            starts at age GAP + 2. Each distance
                                            must show a hit, a start, a collision
                                            and a hit at the gap after a write,
                                            and a first packet on another lane
incast                 full                 at AGE_PERIOD 2, all four lanes send a
                                            new flow to one leaf of bank 3 in every
                                            cycle, so both tiles read that bank in
                                            every cycle. The leaf is fed metrics 1
                                            to 7 on 14 of its 16 members for five
                                            epochs, with arrivals for other leaves
                                            throughout, and its feedback then stops
                                            for 24 more epochs. Every decision and
                                            counter is checked by the model, and
                                            TILE_USE, TILE_OVF, TILE_RSV and
                                            ROW_READS are read under traffic
                                            against its counts. While fed, every
                                            congestion choice must take one of the
                                            two unwritten members. After the
                                            feedback stops, a written member may be
                                            chosen only once its metric is at most
                                            the age in epochs, and at least one must
                                            be. At ages 10 to 14
                                            and 18 to 23 epochs every member must
                                            take at least half of an even share of
                                            the choices and the unwritten two at
                                            most half of all, TILE_RSV must count
                                            between one refusal in seven cycles
                                            and one in six, and every SCRUB_OVR
                                            read is compared with the model's
                                            zero, so the bound of section 4 must
                                            hold throughout (R3.2)
incast_pair            full                 incast with two leaves of bank 3, taken
                                            in turn by the lanes, each fed its own
                                            metric pattern
incast_age1            full                 incast with AGE_PERIOD written as 1,
                                            which must read back 2 as the model
                                            predicts, fed for 18 epochs and then
                                            aged for 24, so at least 40 epochs at
                                            the smallest period in force. The
                                            checks of incast apply, SCRUB_OVR
                                            included. Note that this
                                            load keeps SCRUB_OVR at zero with a
                                            period of one tick too, so a period of
                                            1 in force is caught only by the
                                            AGE_PERIOD read and by the decisions
                                            against the model
incast_scrub_edge      full                 incast at AGE_PERIOD 2 with CLK_PERIOD
                                            set so that three age periods span
                                            about 1,048 cycles. One entry in every
                                            other row of columns 1 to 3 of bank 3
                                            is written with metric 7 first, and
                                            lanes 1 to 3 then write those columns
                                            in every cycle, cycling over the
                                            entries of one leaf. The checks of
                                            incast apply, CTB_DROP is read against
                                            the model, and the shortest three
                                            periods must lie between 1,041 and
                                            1,056 cycles, so that SCRUB_OVR is
                                            compared with zero at the edge of
                                            section 8.4
fwd_spacing            full, hash_flowlet   two packets of one flow in one lane at
                                            every spacing of 1 to 14 cycles, and
                                            runs of 3 to 5 at spacings of 1 and 2,
                                            with the first packet a start on an
                                            empty entry, a hit exactly G quanta
                                            after a priming packet, which rewrites
                                            the timestamp (the next one G + 1
                                            after it, which hits only through that
                                            write),
                                            a collision of a flow with the
                                            same index and another tag, a hit on a
                                            path that is down in its snapshot, and
                                            that case with the new path down for the
                                            second packet. Each lane has a group of
                                            two members of its own. Every decision
                                            and counter read is checked by the
                                            model, each packet's class and uplink
                                            against the plan, and the classes of
                                            the later packets are printed
wbuf_drop              full, hash_flowlet   with CONG_EN clear and gap 2000, new
                                            flows on one bank of a lane in every
                                            cycle keep the lane's lookups on that
                                            bank and fill its write buffer. Nine
                                            phases: 1,500 cycles of new flows on
                                            every bank of all lanes; bursts of 15
                                            to 53 on one lane, then each flow once
                                            more; random bursts with idle cycles and
                                            other banks between; all four lanes at
                                            once; a second write to an entry still
                                            in a slot (a partner flow's collision
                                            or a hit) so that it merges; a packet 1
                                            to 11 or 13 cycles behind a dropped
                                            write, which must hit, and the flow's
                                            next packet, which must start unless
                                            the hit wrote; 3,000 cycles of a random
                                            mix on a hot bank per lane; a flush
                                            with two lanes full; and a burst after
                                            that init. Every decision is checked by
                                            the model, so a flow whose write was
                                            dropped must take the path that the
                                            fallback of section 5.11 finds. The
                                            drops of
                                            the single-lane bursts, of the four
                                            lanes and of the flush (the pushes of F
                                            to F+2, none later) must equal counts
                                            worked out from the rules of section
                                            5.10 without the model, and WB_DROP
                                            read four cycles after the last drop of
                                            the flush must show it. After each
                                            phase WB_DROP must equal the model, the
                                            WB_DROP bit of IRQ_STATUS must be set
                                            exactly when the phase dropped a write,
                                            and ``irq`` must stay low up to the
                                            cycle after the first drop, be high two
                                            cycles after it, follow each read in the
                                            next cycle and be low two cycles after
                                            the W1C
wbuf_drop_cong         full                 wbuf_drop with CONG_EN set, so that a
                                            start that is not covered takes the
                                            hash path while a covered one takes a
                                            tile, and the reorder check must find
                                            no flow moved after a dropped write
keep_drop              full                 CONG_EN set, GAP 400 and group 0 with
                                            uplinks 0 to 12 in turn over its slots.
                                            Lane 0 carries 40 new flows of bank 2,
                                            each on its own row and found with the
                                            model's H0, one a cycle, then the same
                                            40 flows in the same order. The later
                                            writes of the first round are dropped.
                                            Every second packet must take the uplink
                                            of the first, in the design's outputs
                                            and in the model's decisions, beside the
                                            decision compare and the reorder check.
                                            The phase must drop writes, and WB_DROP
                                            is printed
keep_drop_line         full                 keep_drop at line rate, 14 descriptors
                                            in every 15 cycles, with 60 flows of
                                            bank 5 and then the same 60. A second
                                            phase sets GAP to 3 quanta and sends
                                            eight flows of bank 1 every 50 cycles
                                            for 32 rounds while new flows of bank 5
                                            fill the other cycles at line rate and
                                            hold the buffer full. The timestamp
                                            writes of their hits are dropped, so the
                                            bank's entry goes stale, and no flow may
                                            move in the design's outputs or in the
                                            model's decisions. The model must drop
                                            some of those writes and classify some
                                            packets as hits by the fallback of
                                            section 5.11
sweep                  full, hash_flowlet   with CONG_EN clear, five phases. In
                                            cancel, 24 expired entries on one bank
                                            of a quiet lane each get a packet of
                                            their flow at an offset of -16 to +7
                                            cycles from the engine's read of the
                                            row, aimed from the model's engine, and
                                            FLT_WRITES is read after each. In clear,
                                            at eight cycles a quantum and gap 16, 96
                                            flows return one wrap and at most 16
                                            quanta after their last write and must
                                            start. In
                                            busy, a new flow on one bank of lane 0
                                            in every cycle for 14,156 cycles holds
                                            that bank's engine, SWEEP_OVR must grow,
                                            and reads of it back to back around the
                                            overrun must lie between the counts
                                            after cycles t-4 and t of their data
                                            cycle t. In wrap, at two quanta a cycle and
                                            gap 64, every pass overruns and 128 flows
                                            return one wrap and at most 63 quanta
                                            after their last write, and both a flow
                                            that keeps
                                            its path after the wrap and one whose
                                            entry the sweeper cleared must occur.
                                            After each phase SWEEP_OVR must equal the
                                            model and its IRQ_STATUS bit must be set
                                            exactly when the phase overran, and a
                                            last phase at the reset period must not
                                            overrun
sweep_restart          full, hash_flowlet   with CONG_EN clear and traffic on lane
                                            0, two phases that make a pass reach
                                            its limit only in a restart cycle
                                            (section 5.8). In clear, at two quanta a
                                            cycle and gap 64 (L = 1024), nine
                                            flushes each place their first clear
                                            cycle -2 to +2 cycles from cycle R+L+2 of
                                            the pass that started after the last
                                            clear cycle R, on all four lanes. In
                                            end, at four cycles a quantum and gap
                                            2048 (L = 1023), lanes 1 to 3 carry no
                                            descriptor for eight passes of exactly
                                            4,097 cycles, one in four of which
                                            reaches L+1 changes only in its restart
                                            cycle. The outcome of each trial and
                                            pass, worked out from the recorded
                                            timestamps, must match the model's
                                            per-lane counts, SWEEP_OVR must grow by
                                            exactly the counted passes and its
                                            IRQ_STATUS bit must be set only after a
                                            counted trial, and both cases must occur
sweep_parity           full, hash_flowlet   at four cycles a quantum and gap 16, 24
                                            one-packet flows on a lane with no other
                                            traffic, 12 of them with one bit other
                                            than valid and ts flipped in the bank.
                                            Once the model's engines have tested
                                            each entry while expired, the flipped
                                            words must be unchanged, the others
                                            must hold valid clear with the parity
                                            recomputed, FLT_PERR and its IRQ_STATUS
                                            bit must not have moved, and the model
                                            must show a skip of every flipped entry
                                            and a sweep write of every other one.
                                            The flows then return before the wrap,
                                            each return must start, and FLT_PERR
                                            must grow by 12
sweep_gap              full, hash_flowlet   with CONG_EN clear, a GAP write that
                                            lowers the pass limit takes effect from
                                            2 cycles before to 2 cycles after a
                                            restart cycle (sections 3.1 and 5.8). In
                                            end, no lane carries a descriptor,
                                            passes take exactly 4,097 cycles at four
                                            cycles a quantum and gap 16, and 15
                                            trials lower the limit at every offset
                                            to 511 for two cycles or for 1,000
                                            cycles after the restart, or to one
                                            below the pass time of the restart cycle
                                            for two cycles. Two more trials of the
                                            last kind, at offsets -1 and -2, wait
                                            for a pass whose timestamp changes in
                                            the cycle before its restart cycle, so
                                            that only the restart cycle reaches the
                                            new limit. In clear, at two quanta a
                                            cycle, gap 64 and traffic on every lane,
                                            six flushes place their first clear
                                            cycle 1,000 cycles into a pass and the
                                            write takes effect one cycle before, in
                                            or after it, to 511 or to one below the
                                            pass time of the clear cycle. Every
                                            trial checks from the recorded GAP
                                            values that each write took effect in
                                            its planned cycle, which for the
                                            write-back of a held trial is 1,002
                                            cycles after the restart, and reading
                                            the record of a cycle not yet run fails
                                            the test. The outcome of each trial,
                                            worked out from the recorded timestamps
                                            and GAP values, must match the model's
                                            per-lane counts, SWEEP_OVR must grow by
                                            four exactly for a counted trial, its
                                            IRQ_STATUS bit must be set only then,
                                            and each phase must reach, at offset -1,
                                            both a counted pass and one over only in
                                            the restart cycle, one over in the
                                            restart cycle at offset 0 and none at
                                            offset +1
sweep_wrap_pass        full, hash_flowlet   CLK_PERIOD 3.125 ns, 64 ns quanta and
                                            GAP 1000, so A = 2047 and L = 1024, with
                                            group 0 of members 0 to 7 and no other
                                            traffic. In wrap, flow X at index 0 of
                                            lane 0 is written just after the
                                            engine reads its row, and the visits
                                            about every 200 quanta are timed from
                                            the model's engine rows. X's bank word
                                            must stay valid up to age 2047 and be
                                            cleared by the first visit past it.
                                            Lane 0 then carries a new flow of bank 0
                                            in every cycle for 870 quanta, idles to
                                            row 2047, carries the same load from
                                            three cycles before the restart, and X's
                                            packet 100 cycles after the next visit
                                            must start. In two passes, entry Y of
                                            lane 1 is visited at age 2000 early in
                                            a pass, a load on another bank holds
                                            that pass to about 950 quanta, and a
                                            load on Y's bank from the next restart
                                            moves the next visit to age 3702, which
                                            must clear Y with neither pass over L.
                                            In mark, entry Z of lane 2 is marked by a
                                            dropped write of another index with the
                                            same bits [10:3] and visited at age 2204.
                                            The mark must not hold back the clear, so
                                            its bank word must be cleared, the model
                                            must find it expired while marked, and
                                            Z's next packet must start on the hash
                                            path by the fallback. Every decision,
                                            SWEEP_OVR and FLT_WRITES is checked by
                                            the model
mark_idle              full, hash_flowlet   CLK_PERIOD 3.125 ns, 64 ns quanta, GAP
                                            400 and CONG_EN set, after the post-init
                                            window. Flow X at index 0 of lane 0,
                                            found with the model's H0, sends once and
                                            idles. About 1,200 quanta later lane 0
                                            takes 66 new flows of bank 1 in 66
                                            cycles, of which descriptors 35 to 42 are
                                            on rows 0, 256, ..., 1792, the mark bit
                                            of X, and the model must drop their
                                            writes. X's packet 1,300 quanta after its
                                            first is marked but in no run, and the
                                            fallback must judge its age against G, so
                                            it must start on the hash path (kind
                                            hash), where the fallback without an age
                                            limit kept its uplink
mark_wrap              full, hash_flowlet   mark_idle at GAP 1000 (A = 2047, L =
                                            1024), with the burst at X's ages of
                                            about 1,900, 2,750 and 3,600 quanta, so
                                            that X's index stays marked from before
                                            its clear age to past the wrap. X's bank
                                            word, read at age 4,090, must be cleared,
                                            X's packet at age 4,246 must start on the
                                            hash path, and SWEEP_OVR must stay zero
mark_refresh           full, hash_flowlet   GAP 400, CONG_EN set in the full build.
                                            Flow X of bank 2 starts and its install
                                            lands, then lane 0 takes a new flow of
                                            bank 2 in every cycle, so the bank is
                                            read in every cycle and the buffer stays
                                            full. X comes again every 100 quanta, 24
                                            times, and every return must keep X's
                                            first uplink with kind keep, past the
                                            clear age, as its hit write takes an
                                            expired slot (K13)
mark_stale             full, hash_flowlet   GAP 400. Flow X at index 0 sends once and
                                            idles, and from 10 quanta later lane 0
                                            takes a new flow of bank 1 in every cycle,
                                            dropping writes at X's mark bit. X's
                                            packet 1,300 quanta after its first must
                                            start on the hash path, not keep its
                                            uplink (K14)
gap_rule               full, hash_flowlet   CONG_EN clear, 64 ns quanta, at GAP 1 and
                                            at GAP 4. Each of 24 new flows of lane 0
                                            sends in the first cycle of a quantum T1
                                            and again in the last cycle of T1 + GAP +
                                            1, and the second packet must start on
                                            the hash path at age GAP + 1 and not keep
                                            the path. Then each of 24 new flows sends
                                            twice one quantum apart, every second
                                            packet must hit at age 1, and FLT_WRITES
                                            must grow by exactly 48, because a hit
                                            rewrites a timestamp that differs
remap_drop             full, hash_flowlet   GAP 400, CONG_EN set, group 0 with member
                                            m on slots 32m to 32m+31 and uplink 0
                                            down from the start. Lane 0 takes 40 new
                                            flows of bank 2 whose slots lie on member
                                            0, found with the model's hashes, in 40
                                            cycles, so they start off uplink 0 and
                                            the later installs are dropped. Uplink 6
                                            falls in cycle t+45 and the same 40 flows
                                            follow from t+60. No flow whose first
                                            uplink stayed up may move, by the test's
                                            own count and by the reorder check
                                            (K6)
remap_return           full, hash_flowlet   remap_drop with four changes between the
                                            rounds: uplink 0, the flows' slot
                                            member, comes back up; uplink 5, down
                                            from the start, comes back up; uplink
                                            7 falls; uplink 3, which carries flows,
                                            falls and returns. No flow may move but
                                            those on uplink 3, which must stay on
                                            uplink 4, and no flow may go back to a
                                            member that returned while the lane is
                                            unsettled. Each decision is also checked
                                            against the hash path of section 6.3
                                            computed in the test (K6)
remap_back             full, hash_flowlet   the flows are stored on uplink 3 first,
                                            uplink 3 falls, their remap starts to
                                            uplink 4 are dropped and uplink 3
                                            returns. Their next packets must stay on
                                            uplink 4, because the old entries'
                                            path no longer stands (K10)
remap_settle           full, hash_flowlet   after a remap_drop round the lane idles
                                            until its marks have rolled out, and
                                            probes two cycles apart take new flows
                                            whose slot member is uplink 0, which
                                            came back during the round. Probes up
                                            to the settle cycle must take the remap
                                            path and later ones kind hash on uplink
                                            0, at the cycle that the model gives
remap_weight           full, hash_flowlet   remap_drop with every uplink but 0 up
                                            and a WEIGHT0 write of 0x14111111 (uplink
                                            6 at weight 4) in place of the fall.
                                            WB_DROP must grow and every flow must
                                            keep its uplink, by kind keep, remap or a
                                            congestion choice of the same uplink
                                            (K11)
remap_reserve          full, hash_flowlet   group 0 with only uplinks 0 and 1 up at
                                            the lane's last settled cycle. 40 new
                                            flows of bank 2 unsettle it, uplinks 4
                                            and 6 come up, 0 and 1 fall, and 40 new
                                            flows with slot member 0 take uplink 4.
                                            Uplink 2 then comes up, and the same 40
                                            flows must keep uplink 4 (K12)
remap_level            full, hash_flowlet   group 0 with uplinks 0, 1 and 8 to 63 up
                                            at the lane's last settled cycle. 40 new
                                            flows of bank 2 unsettle it, uplinks 4
                                            and 6 come up and 0 and 1 fall, 40 flows
                                            with slot member 0 take 4 or 6, 4 and 6
                                            fall and 2 and 3 come up, and 40 other
                                            flows take 2 or 3 with installs dropped.
                                            Uplink 0 then comes up, and those 40
                                            flows must keep their uplinks (K15)
run_long               full                 GAP 400. Flow X's install lands, then
                                            new flows read bank 2 in every cycle,
                                            once with 48-cycle pauses and once as
                                            2,047 continuing flows, and X comes
                                            every 100 quanta with its hit writes
                                            dropped. Every packet of X must keep its
                                            uplink with kind keep, also over a run
                                            longer than 4096 quanta and when GAP
                                            falls during the run (K16)
run_alias              full, hash_flowlet   GAP 400, CONG_EN clear. Flow X at index 0
                                            sends once, flows Z1 to Z4 of bank 2 at
                                            its mark with other run keys have their
                                            hit writes dropped under a flood, and
                                            X's packet 1,300 quanta later must start
                                            (K17)
wbuf_pin               full                 GAP 16. Flow X's install waits in a slot
                                            of a bank read in every cycle, X reads
                                            it at age 16 at the end of a quantum
                                            while another flow's hit write would
                                            replace it, and X's later packets two
                                            quanta apart must keep its uplink (K18)
remap_flap             full, hash_flowlet   40,000 cycles of new and continuing
                                            flows crowded on one or two flowlet
                                            banks of lane 0, light traffic on the
                                            other lanes, and the members of group 0
                                            falling and returning several times a
                                            thousand cycles (uplinks 6 and 7 stay
                                            up). Every decision against the model
                                            and the reorder check, with counts of
                                            unsettled remaps and of flows kept
                                            across status changes after a dropped
                                            write (K6, K10)
commit_line_rate       full                 48 commits, mostly of a third group and
                                            some of the two alternating groups,
                                            while lane 0 alternates two groups with
                                            slots in one member macro at the rate of
                                            84-byte frames on 200 Gb/s with random
                                            pauses, and lanes 1 to 3 carry random
                                            flows at the same line rate. Busy must
                                            be set from C+1 to F+8 and clear from
                                            F+9, with F the first free cycle worked
                                            out from the stimulus record, F-C must
                                            not exceed N, the longest busy run of
                                            any lane macro plus one, N must not
                                            exceed 15, and COMMIT_WAIT must grow by
                                            F-C-1 and match the model (R3.1)
chg_words              all                  eight groups whose 32-slot member words
                                            name a different uplink at every slot
                                            position, looked up by new flows aimed
                                            with the model's H1 on all four lanes in
                                            every cycle: every slot of a group in
                                            turn, one word of one group, words 3 and
                                            4 or 0 and 7 in turn, one word of two
                                            groups in turn, the same with one free
                                            cycle in 8 to 24, and runs of 1 to 6.
                                            Commits of whole groups or of two swapped
                                            words land under lookups of that group
                                            and of others, one is refused at F+7 or
                                            F+8 and the next taken at F+9 or F+10,
                                            and the shadow is edited while busy.
                                            Every decision is checked by the model.
                                            Busy in COMMIT_STAT and STATUS, read back
                                            to back and with its data at F+7 to F+10,
                                            must be set from C+1 to F+8, with F from
                                            the model and the stimulus record, and
                                            COMMIT_WAIT, read in and after the busy
                                            time, must lie between the model's counts
                                            four cycles before and in its data cycle
                                            and grow by F-C-1
weight_ties            full                 one group of members 0 to 3 at weights
                                            1, 2, 4 and 8, every member tied, alone
                                            and with two other groups' starts
                                            interleaved in the same tile, then two
                                            groups strictly alternating; the tie
                                            choices of each group must equal its
                                            weight shares exactly over whole turns,
                                            and a run over both tiles is checked
                                            choice by choice (WG2)
weight_remap           full, hash_only      a mixed-weight group with one member
                                            down, then two (one through ADMIN_DOWN),
                                            then new weights; every remap checked
                                            against section 6.3 computed in the
                                            test, each survivor's share printed
                                            beside w/W
weight_max             all                  W = 945 with k = W-1 and k = 0, W = 512
                                            with dividend 65535, and one live member
                                            of weight 15 at every k
weight_writes          all                  WEIGHT writes under traffic, writes
                                            ending in t+4 to t+9 of a remapped
                                            descriptor, writes landing in t+8 to
                                            t+14, back-to-back writes, a write of 0
                                            and partial PSTRB writes (WG1)
weight_commit          full                 commits, an uplink down and an ADMIN_DOWN
                                            uplink while weights differ, under
                                            traffic
weight_ones            all                  every weight 1, at reset and written back
                                            after other values: remaps against the
                                            unweighted k-th set bit, ties taken in
                                            turn
weight_random          all                  random weight vectors and fields (zero
                                            fields included) written under traffic
                                            in bursts, random member sets, commits,
                                            disables, flaps and a flush; every remap
                                            recomputed from a list of live members
                                            repeated by weight, and the tiles' group
                                            state replayed
t2w                    full, hash_only      the T2 fabric with 16 members each of
                                            100G, 200G, 400G and 800G, SPEED codes to
                                            match, weights 1, 2, 4 and 8 and slots in
                                            proportion, 70% load and the
                                            heavy-tailed mix; fails above 1.15 in the
                                            full build
wedge_commit           all                  a WEIGHT write ending 12 cycles before
                                            to 12 cycles after a COMMIT, a disable
                                            or a COMMIT beside a flush of the group
                                            whose live members it weights, under
                                            fresh flows on all four lanes; keys at
                                            t = C, C+1, W-7 and W-6 are chosen so
                                            that each side of the edge gives another
                                            decision, and every decision is worked
                                            out with the members of cycle t and the
                                            weights of t+7
wedge_flows            all                  flows sent again after writes to the
                                            weights of non-members, of members down
                                            on the port or by ADMIN_DOWN, and of
                                            live members, with SPEED codes that
                                            disagree with the weights. No flow may
                                            move, except a remapped flow of the
                                            hash-only build after a live member's
                                            weight changes, and at least one must
                                            move there
wedge_tie_writes       full                 WEIGHT writes every 4 to 12 cycles of a
                                            one-start-a-cycle tie run, at least 100
                                            choices whose run update differs under
                                            a vector of t+1 to t+6 and 100 under
                                            t+8 to t+16; status changes that leave
                                            one, none or part of the tied set live;
                                            all 64 uplinks at weight 15 with one
                                            ADMIN_DOWN (W = 945), two whole turns
                                            in each tile. Every choice is replayed
                                            from section 8.2 of the specification
wedge_tie_state        full                 the tie state of a group held in
                                            mid-run across a commit of the same
                                            slots, a commit that drops the uplink
                                            under the pointer, a disable and
                                            commit, a flush, and one or no live
                                            member; eight granted requests whose
                                            class is a collision take the hash path
                                            and must still move the state
wedge_lanes            full                 one group started on four, three and two
                                            lanes in every cycle, so that both tiles
                                            choose for it in one cycle; exact weight
                                            shares in each tile over ten turns, the
                                            same under weight writes, and TILE_USE
                                            and TILE_OVF against the test's own
                                            arbitration
wedge_cong             full                 two weighted groups interleaved in one
                                            tile while feedback arrivals and
                                            transmit load on chosen members narrow
                                            the tied set, with a new M in each of
                                            ten phases, a member down in one and new
                                            weights half way. The test works out v
                                            of section 8.2 from its own estimators
                                            and the feedback it sent, and checks
                                            that every congestion choice lies in M,
                                            that over whole turns of P with M fixed
                                            every uplink of M takes exactly its
                                            weight's share, and that a single
                                            minimum leaves P and C, so the next tied
                                            choice carries on from them. Each group
                                            needs in tile 0 three strict tied sets
                                            with whole turns, 40 whole turns, 150
                                            single minima and 60 tied choices after
                                            one, 20 of them inside a run and 20
                                            where a moved state would choose
                                            otherwise, and 50 choices must have M
                                            narrowed by a local estimate. The test's
                                            estimators and M are compared with the
                                            model's in every cycle and choice
skew_random            full                 150,000 cycles with SKEW_EN and ADAPT_EN
                                            set, stamp and report arrivals from
                                            random leaves, random ``pick_stamp``,
                                            feature register writes, SKEW_INFO
                                            reads, flushes, and window entry and
                                            result faults, each placed 7,500 cycles
                                            after the last of its kind (a result
                                            fault only while SKEW_EN is set). Each
                                            fault is placed on the first leaf found,
                                            searching cycle by cycle, that has no
                                            sample, result or pick of its own in
                                            flight and no earlier fault still in the
                                            word, because a second flip would
                                            restore its parity. A result fault also
                                            needs a pending result. At least 5
                                            faults of each kind must be placed
skew_reduced           hash_flowlet,        feature registers read as zero and
                       hash_only            ignore writes, ``dec_stamp`` checked
skew_collide           full                 two flows of one index with a short
                                            adaptive gap and GAP (AG1). The short-gap
                                            flow must hit after an idle time of its
                                            gap and start after two quanta more, and
                                            it must collide with the long-gap flow's
                                            entry inside GAP, which the owner then
                                            keeps
skew_windows           full                 one path class, windows below and at
                                            SKEW_CLASSES, a window two back, a
                                            window entry parity error, a flush with
                                            a result pending (AG2). Last, a result
                                            that pointer writes of another leaf of
                                            its bank keep in its slot until cycle
                                            F+8 of an init must be discarded and
                                            never reported
skew_every             full                 one lane alternating two leaves at
                                            STAMP_EVERY 2, 4, 8 and 16 (AG3)
skew_shift             full                 STAMP_SHIFT write and flush around
                                            written, queued and arriving reports
                                            (AG4)
skew_saturate          full                 the largest report at the largest
                                            shift, payloads above 255, spreads of
                                            400 and 511 (AG6)
skew_age0              full                 AGE_PERIOD 0 with windows closing and
                                            reports going stale (AG7). The window
                                            number then runs through its 15-bit
                                            wrap, where window 32767 must count as
                                            the one just before window 0 and window
                                            32766 as two back, with no result
skew_result_race       full                 results written at a+0 to a+4 of a pick
                                            of their leaf, SKEW_LOST, a result
                                            parity error
skew_reports           full                 four reports in one cycle, a full
                                            report queue, GAP_DROP
skew_writes            full                 ADAPT_EN and GAP written under traffic,
                                            GAP below a fresh adaptive gap
skew_fresh             full                 freshness running out, writes at window
                                            boundaries, SKEW_INFO reads
skew_unpicked          full                 a report for a leaf never picked and
                                            stamps from a leaf never picked. A flow
                                            to the reported leaf must hit after an
                                            idle time of G and start after G + 2
skew_reset             full                 reset in mid-traffic with the feature
                                            on, then an APB write, a stamp and a
                                            report in cycle 0
t5                     full                 T5 (AG8): T2's fabric with spine base
                                            delays, leaf clocks, stamps, skew
                                            reports and out-of-order counts, 2 ms
                                            window; fails on either T5 target
t5_gap2, t5_gap200     full                 the same fabric with ADAPT_EN clear at
                                            GAP 2 us and 200 us, figures printed
=====================  ===================  =========================================

The t2w test fails in the full build, so it is listed in
``dv/known_failures.txt``. Its max/mean is 1.213 against the 1.15 of T2W on
its fixed seed (``make test-top_t2w_full``), and it was 1.202 and 1.210 on
two other seeds of an earlier revision. The worst uplinks are 100G members, whose extra load comes from flows
kept inside their flowlets and not from the congestion choices, which are
shared nearly evenly by weight. A second design kept a member's tie run across
changes of the tied set, and a variant of it also counted single minima at the
pointer. They gave 1.266 and 1.223 on the same seed and were not kept, so the
tie rule is not the lever. A gap or flowlet rule that reflects the uplink's
speed is not part of the weighted groups.

A test is added by writing a function in one of the test files
(``dv/tb/tb_tests.cpp``, ``tb_corner.cpp``, ``tb_fabric.cpp``,
``tb_errors.cpp``, ``tb_review.cpp``, ``tb_pick.cpp``, ``tb_tile.cpp``,
``tb_bound.cpp``, ``tb_incast.cpp``, ``tb_wbuf.cpp``, ``tb_sweep.cpp``,
``tb_keep.cpp``, ``tb_fwd.cpp``, ``tb_chg.cpp``, ``tb_weight.cpp``, ``tb_wedge.cpp``,
``tb_skew.cpp``, ``tb_repair.cpp`` or ``tb_cover.cpp``),
declaring it in the header of that file and naming it in the table of
``dv/tb/tb_main.cpp``. One ``TB_TEST`` line with its builds, time-out and seed
is then added to the make fragment of that file (``dv/tb/tb.mk``,
``tb_corner.mk``, ``tb_fabric.mk``, ``tb_errors.mk``, ``tb_review.mk``,
``tb_pick.mk``, ``tb_bound.mk``, ``tb_incast.mk``, ``tb_wbuf.mk``,
``tb_sweep.mk``, ``tb_keep.mk``, ``tb_fwd.mk``, ``tb_chg.mk``, ``tb_weight.mk``,
``tb_wedge.mk``, ``tb_repair.mk`` or ``dv/cov/cov.mk``). A new test file is added to ``TB_SOURCES`` in
``dv/tb/tb.mk``.

2.2 Unit tests
--------------

The unit tests drive single units, and ``asl_top`` in the latency tests,
through Verilator from C++ against models of their own. Each is added to
``make test`` as ``test-<test>``. The unit tests are listed in the table
below.

======================  ==============  ==========================================
Test                    Unit            Check
======================  ==============  ==========================================
age                     asl_age         timebase, tick, epoch and init start
                                        against a cycle model
chg_mod                 asl_chg_mod     the remap modulo for every dividend and
                                        every total weight W from 0 to 960
                                        (DR7, WG3)
chg_wsel                asl_chg_wsum,   the weight sums, modulo and weighted
                        asl_chg_mod,    select chained as in the lane, 703,120
                        asl_chg_wsel    descriptors back to back: 512 for every
                                        W from 1 to 960 with k = W-1 and 0, all
                                        weights 1 against the k-th set bit, one
                                        live member, all 64 at weight 15 and
                                        none live, each against section 6.3
                                        computed in the test
chg_tables              asl_chg         group tables, window accesses, commits
                                        and the hash path against a model, with
                                        reads racing a commit, on a lane that is
                                        settled in every cycle
chg_base                asl_chg_lane    400,000 cycles of descriptors served from
                                        the commit buffer with a free snapshot,
                                        settled flag and weights: kind, remap
                                        start, standing set and mask at s15
                                        against sections 6.3 and 6.4 computed in
                                        the test, with every remap case (start
                                        down, walked, wrapped, BM empty, UM
                                        empty), and later packets of a flow
                                        checked to keep their path while no
                                        cycle between was settled (K6). The
                                        base weights and every rule of the
                                        closed reserve levels are modelled, with
                                        a directed phase for four levels, the
                                        limit, compaction and the clear, and flows
                                        kept across WEIGHT writes on an
                                        unsettled lane and through a closed
                                        reserve (K11, K12)
lane_walk               asl_lane_walk   every start against 12.8 million vectors
                                        (empty, one bit, all ones, bits only
                                        below or above the start), against the
                                        first uplink at or above the start
csr                     asl_csr         registers, APB responses, commands, busy
                                        refusals, counters and ``irq`` against a
                                        register model in the full build
csr_sat                 asl_csr         the same with counters cut to 6 bits, so
                                        that they saturate
csr_hash_only           asl_csr         the same without congestion or flowlets
csr_header              register map    the values of ``sw/include/asl_regs.h``
                                        against ``rtl/include/asl_regs.vh``, the
                                        counters one word apart up to
                                        COMMIT_WAIT and the 11 interrupt masks
ctb_random              asl_ctb         four writes a cycle and every row read
                                        against a queue and decay model, with
                                        parity flips, an init and a reset (DR4)
ctb_queue               asl_ctb         one column queue written in every cycle,
                                        with its drops counted (DR4)
ctb_scrub               asl_ctb         scrub passes under sparse writes with
                                        parity flips
ctb_race                asl_ctb         writes and reads aimed at the rows that
                                        the scrub visits after an epoch advance
ctb_overrun             asl_ctb         an epoch fast enough that a scrub pass
                                        must overrun
ctb_saturate            asl_ctb         two columns of one bank written in every
                                        cycle for 100 epochs, every row read
                                        against the model and SCRUB_OVR zero
                                        (scrub cycles)
ctb_read_starve         asl_ctb         the two saturated columns of ctb_saturate
                                        with both tiles aimed at their bank in
                                        every cycle, tile 1 refused by the bench
                                        after five cycles (section 8.1), every
                                        row read against the model
fbtx_random             asl_ctb and     random arrivals and picks against a model
                        asl_fbtx        of the to-leaf table and the pick port,
                                        with parity flips, an init and a reset
fbtx_race               asl_ctb and     an arrival at every offset of -2 to 5
                        asl_fbtx        cycles from a pick of the same entry
                                        (DR5, second review case 6)
fbtx_dense              asl_ctb and     arrivals and picks in 90% of cycles on a
                        asl_fbtx        pool of four leaves, with an init
dre_directed            asl_dre         saturation, decay at several shifts and
                                        the quantizer for every speed code and
                                        threshold pattern against a cycle model
dre_random              asl_dre         1,000,000 random cycles against the model
fbrx                    asl_fbrx        shim fields of arrivals against a field
                                        model, with resets in mid-traffic
flt_unit                asl_flt         lookups, forwarding at every spacing of 1
                                        to 15 cycles, the write buffer, the
                                        sweeper, the timestamp wrap, parity
                                        errors and the init clear against a
                                        one-at-a-time model (DR1, DR8), and the
                                        s7 and s14 look-ahead views and the
                                        forward select in every cycle (L1, L2),
                                        the run flag and run age of every lookup
                                        for the run key of its entry as it
                                        stands in t+5, and rows marked by a run
                                        of drops, which
                                        must be valid at the clear age and
                                        cleared one quantum later (K7). Slots,
                                        banks, WB_DROP, FLT_WRITES and SWEEP_OVR
                                        are checked in every cycle, with 14
                                        directed checks of expiry, of a hit's
                                        write replacing the first expired slot
                                        (also when that slot drains in the same
                                        cycle), of other writes dropping beside
                                        it, of runs set by dropped hit writes
                                        only, of a slot held back by a lookup in
                                        flight and replaced once none is left
                                        (K18), of run ages past 4096 quanta
                                        saturated at 4095, of two flows sharing
                                        a run key, and random hits on one or two
                                        banks that replace about 4,000 slots
                                        (K13, K14)
flt_sweep               asl_flt         sweeper writes against drains and lookups
                                        in its window, at 2 rows a bank, then a
                                        lookup of every entry at its clear age,
                                        where it must be valid, and one quantum
                                        later, where it must be cleared, at GAP
                                        16, 2046, 2047, 2048 and 3072, and
                                        FLT_WRITES in every cycle with sweep
                                        writes made while a slot holds the
                                        index (K13)
hash                    asl_hash        H0 and H1 against zlib's ``crc32``
                                        around seed loads and a reset (DR10)
lane_flt                asl_lane and    one lane with its store: classes, tile
                        asl_flt         requests, decisions and events against a
                                        one-at-a-time cycle model, with the gap,
                                        status and group state changing at random
                                        (L1 to L4), then after an init the same
                                        phases with the adaptive value of each
                                        descriptor not in use, below, equal to or
                                        above GAP (AG1), and last the flows of one
                                        bank that fill the write buffer. The
                                        lane's write with its timestamp and hit
                                        flag, and the mark, run flag and run age
                                        at s8, are checked in every cycle, and
                                        directed decisions put run ages on and
                                        one past G and GAP, an idle entry at a
                                        marked index with another key in a run
                                        (a start), an idle flow kept by a flow
                                        with its key, a run of 4,221 quanta with
                                        G falling after it, a cleared entry kept
                                        and written valid again, and a full
                                        buffer in which a hit write takes an
                                        expired slot (K7, K13, K14, K16, K17). Every series
                                        crosses the timestamp wrap, and hits one
                                        quantum old, own flows at ages G and
                                        G + 1, other flows at GAP and GAP + 1,
                                        windows that reach below 0 and held
                                        entries written before the wrap must all
                                        occur
latency_<build>         asl_top         decision latency and reset behaviour,
                                        with a descriptor and an ID read in
                                        cycle 0, in each build
sel_directed            asl_sel         tile arbitration and choice in directed
                                        phases against a model (DR6), and bank
                                        reservation cases: runs of 4, 5, 6 and
                                        30 cycles, alternating leaves, a second
                                        request in another bank, a single
                                        request and a reset
sel_random              asl_sel         300,000 random cycles against the model,
                                        with phases of leaves in one bank
skew_directed           asl_skew        24 directed cases of section 12.4 with
                                        results worked out by hand
skew_random, skew_hot   asl_skew        1,000,000 and 500,000 random cycles
                                        against a cycle model of section 12.4,
                                        window words compared through VPI
gap_directed            asl_gap         27 directed checks of sections 12.5 and
                                        12.6
gap_random              asl_gap         200,000 random cycles against a model of
                                        the queue, ages, clamp and SKEW_INFO
lane_gap                asl_lane and    the lane_flt build and model with a
                        asl_flt         free adaptive value, up to twice GAP,
                                        for 70% of descriptors (AG1), and flows
                                        of one bank, whose fallback limits take
                                        the own gap
fbtx_pend               asl_fbtx        results at -2 to +5 cycles of a pick
                                        that carries a report
ctb_slot                asl_ctb_tol     result slots, merges, cancels and lost
                                        results from the table's ports
======================  ==============  ==========================================

2.3 Formal runs
---------------

The formal runs are started by ``make formal`` and use SymbiYosys with the
smtbmc engine and bitwuzla. They are listed in the table below.

==================  =============================================  ==================
Target              Property                                       Bound
==================  =============================================  ==================
formal-age_equiv    asl_age and its revision of the release 1.2    unbounded proof,
                    netlist (b2a2a9c) give equal outputs in every  k-induction at
                    cycle for a SKEW_WINDOW of 1 to 65535, the     depth 4 in two
                    decision stamp from the 16th clock edge or,    tasks that must
                    with equal power-up contents of its delay      pass, and a
                    line, in every cycle                           negative control
                                                                   that must fail
formal-chg_select   at 16 paths (two blocks), W and block sums     unbounded proof,
                    are the live weight totals, found is set       k-induction at
                    exactly when W is not 0, and for every k       depth 5 (select)
                    below W given as k or k+W the select chooses   and 4 (modulo),
                    the live member m with P(m) <= k < P(m)+w[m]   18 tasks that
                    (one task a member); at 4 paths the modulo     must all pass
                    gives k or k+W for every dividend and every
                    W up to 60, and 0 for W = 0 (WG4)
formal-flt          at 16 entries (2 rows a bank) and a 16-entry   unbounded proof,
                    write buffer, the entry read at s8 and the     k-induction at
                    lane's views of s7, s14 and s15 (the store     depth 1 in 25
                    entry, or the lane's write register under the  tasks that must
                    match flag of the stage) equal a reference     all pass
                    memory updated in descriptor order, the
                    dependence flag is set exactly when an older
                    tracked descriptor of the index entered 1 to
                    8 cycles before, and an entry cleared by the
                    sweeper is accepted only while it is stale
                    (DR1); each descriptor has a free gap up to
                    GAP, and the class of each view follows
                    section 5.3 (AG1)
formal-lane_gap     asl_lane alone, with the store contract that   unbounded proof,
                    formal-flt proves, four store slots and free   k-induction at
                    initial entries: the class of section 5.3      depth 20 in both
                    (a matching tag against G, another against     builds with
                    GAP), G of section 12.6 from the adaptive      flowlets, a cover
                    inputs of t+3 and GAP of t, the fallback       task, and six
                    of section 5.11 with a free mark, run flag     negative controls
                    and run age, the tile request, the             that must fail
                    events, the decision and the write with its
                    hit flag, a hit writing when its quantum
                    changed (AG1, K7, K8, K14)
formal-walk         two walks of asl_lane_walk at 64 uplinks with   unbounded proof
                    one free start: the result is in V when V is   (stateless, depth
                    not empty, no uplink of V lies between the     1), and two
                    start and the result, and a walk over a        negative controls
                    subset of V that still holds the first walk's  that must fail
                    result gives the same result (K6)
formal-pend         at 1 bank of two leaves, with no init and no   bounded, 16
                    arrivals, a skew result's pending bit is       cycles from
                    written 0 only by the pointer write of the     reset
                    pick group that carried its report, and 1
                    only with a result
formal-pick         at 1 bank of 2 rows by 16 tags, with the       bounded, 12
                    queue depth as built, a change set by an       cycles from
                    arrival is cleared only by a pick whose        reset
                    response carries that arrival's metric or a
                    later one (DR5)
formal-mutant_m49   mutant M49 of the table (a deliberate test     unbounded proof,
                    fault) is equivalent: the weight total never   k-induction at
                    exceeds 960, the two reciprocal tables agree   depth 5, with two
                    below it, and a zero total gives a zero        negative controls
                    remainder in both copies                       that must fail
formal-mutant_m56   mutant M56 is equivalent: the tile and its     unbounded proof,
                    mutant give equal outputs, sel_found_s14       k-induction at
                    whenever sel_vld_s14 is set                    depth 4, with a
                                                                   negative control
formal-mutant_m59   mutant M59 is equivalent: asl_csr and its      unbounded proof,
                    mutant give equal outputs in every cycle,      k-induction at
                    WEIGHT transfers included                      depth 4, with a
                                                                   negative control
formal-csr_equiv    asl_csr against its revision before the read   unbounded proof,
                    select and window clean-up (2c93f6d), window   k-induction, two
                    data compared while a request is pending, in   negative controls
                    the builds with and without congestion, with   that must fail
                    no transfer to WEIGHT0..7
formal-wbuf_equiv   the write buffer against its revision before   unbounded proof,
                    the drain picks were made with and without     k-induction, also
                    the pushed entry (a593679), every output and   without equal
                    register, for every push but a hit's write     power-up contents,
                    of a new index into a full buffer with an      with a negative
                    expired slot, which the older revision drops   control
                    and which is assumed away (K13)
formal-gap_equiv    asl_gap against its revision before the clear  unbounded proof,
                    was taken from a flop (9cc54b3), every output  k-induction at
                    in every cycle, at 32 leaves and four table    depth 4, with two
                    rows with every other size as built, with      negative controls
                    equal power-up contents of the tables and      that must fail
                    their read stages
formal-age_equiv    asl_age against its revision of the release    unbounded proof,
                    1.2 netlist (b2a2a9c), every output and        k-induction, also
                    register, SKEW_WINDOW 1 to 65535, the stamp    without equal
                    delay line from equal power-up and from the    power-up contents,
                    16th edge                                      with a negative
                                                                   control
==================  =============================================  ==================

The flowlet-store proof assumes no init clear, no write-buffer drop, no
replacement of an expired slot (neither can occur at 16 entries with a
16-slot buffer), lane
writes stamped with the current timestamp, a timestamp that moves at most one
quantum a cycle, a constant gap of 1 to 2030 quanta and no timestamp wrap.
GAP 2031 to 3072, a range that contains every GAP whose clear age is GAP,
is not proved. The pick proof assumes no init clear, a cleared table at reset,
at most one arrival a cycle and no parity error.

2.4 Coverage
------------

``make coverage`` rebuilds the top-level tests and the unit tests with
Verilator line coverage, which also counts the arms of if, case and ?:, runs
them with the commands and seeds of their ordinary targets, and merges the
data over tests and builds. Line and branch coverage of the files under
``rtl/`` must each reach 90%. Points that no test can reach are excluded, and
each exclusion is listed with its reason in ``dv/cov/exclusions.txt``. The
unit tests csr_header, flt_unit and flt_sweep and the latency tests are not
part of the run.

3 Cover points
==============

The cover points below are counted from the test logs, that is from the
``stats`` line, the counters printed at the end and the T4 line, and from
the ``cover`` counters that the cov_points test prints for each scenario it
completed. ``make coverage`` reports each point as hit or missed from these
logs, and fails when a point is missed or when the log of a top-level test
that is not a listed known failure is missing or lacks its ``stats`` or
``counters at end`` line. They are not collected as functional coverage in the simulator.

=============================  ==================================================
Cover point                    Tests
=============================  ==================================================
every decision kind            random, t1, review_cases, cov_points
hit, start and collision       random, burst, review_cases, collision_inherited,
                               cov_points
dependent descriptor           burst, review_cases, bank_conflict, flt_parity,
                               cov_points
tile overflow                  t1, random, cong_cases, t3, cov_points
commit under traffic           commit_traffic, random, shadow_flush, irq,
                               cov_points
disable and recommit           random, irq, cov_points
post-init window               smoke, random, gap_phase, seed_flush, cov_points
flush refused while busy       random, seed_flush, cov_regs, cov_points
seeds changed at a flush       random, seed_flush, cov_points
from-leaf queue merge          random, t1, cov_points
bad shim version               random, reset, irq, cov_regs, cov_points
uplink flap inside a burst     burst, cov_points
status and ADMIN_DOWN falls    commit_traffic, cov_points
reset under traffic            reset, cov_points
access in cycle 0              reset, cov_points
=============================  ==================================================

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
ROW_READS and TILE_USE         one each per granted tile request, counted
                               with TILE_RSV in the arbitration cycle t+9
TILE_OVF                       a per-lane decision event, counted when the
                               decision of the refused request is valid
tile reservation               the run count of a bank grows in a cycle in
                               which tile 0 and tile 1 are both granted a
                               leaf of that bank, and is 0 after any other
                               cycle
uncommitted group              its member vector is empty for the tile and the
                               class
age tick                       in cycle c when ``A(c) >> 26`` differs from
                               cycle c-1, and arrival writes take the epoch
                               of the cycle they enter the queue
SCRUB_OVR                      zero, with its interrupt bit, while every
                               three age periods (from an epoch advance to
                               the third after it) span more than 1,040
                               cycles, the bound of section 8.4. The
                               specification gives the scrub's read and
                               rewrite cycles only as bounds, so after the
                               first shorter span neither is compared for
                               the rest of the test, and the counter print
                               gives the cycle of that span. The bound is
                               also taken across an init, for which section
                               8.4 gives no scrub rule
column queues                  one per leaf bank and column (64 in each copy),
                               holding their oldest write in every scrub cycle
COMMIT_WAIT                    counted in each cycle from C+9 to F+7, with F
                               found from every lane's group and slot macro in
                               each cycle from C+1. A disable adds nothing
cancelled pick clear           writes nothing, so it does not hold its
                               column queue
pick counters                  PICKS, PICK_CHANGED, PICK_REFRESH and TL_PERR
                               count in the cycle before the response
interrupt sets                 a set found in cycle c is held in IRQ_STATUS
                               from c+1, and one of bits 11 to 13 from c+2.
                               The specification ties no set to a cycle, so
                               the model's ``irq`` level is compared only in
                               spans in which no enabled bit is set
init in the hash-only build    seeds are loaded at every init as in the other
                               builds
FLT_PERR                       counted in cycle t+8 for a lookup that read a
                               bad entry from its bank in cycle t+3
FLT_WRITES reads               a read that takes its data in cycle t may show
                               any value from the count after cycle t-4 to the
                               count after cycle t, because section 9.2 bounds only
                               when an event is seen
FLT_WRITES after reset         the up to 32 sweep writes on power-up contents
                               (section 5.8) are an unknown offset from 0 to
                               32, narrowed by every read, so a read in a cycle
                               without bank writes fixes it
FLT_WRITES after a clear       the writes of the five cycles up to a
                               CLEAR_CNT may land on either side of it, so
                               they widen the top of the range until reads
                               narrow it again
=============================  ================================================

5 Not yet covered
=================

The items below are not modelled or not tested at the top level.

* Registers of removed units in reduced builds are not compared (LEAF_ID,
  DRE, SPEED and AGE_PERIOD without ``ASL_CONG``, GAP and QUANTUM and the
  STATUS flags in the hash-only build), because the specification does not
  name which registers belong to a removed unit.
* SWEEP_OVR and its interrupt bit are compared exactly in every top-level
  test once 40 cycles have passed since the model's last overrun, and
  FLT_WRITES on every read within the range of section 4. The sweep test makes the sweeper clear entries, cancel its
  writes and overrun on purpose. The flowlet-store proof still assumes no
  timestamp wrap, so the wrap with a late sweeper is covered by simulation
  only.
* SCRUB_OVR and its interrupt bit are compared only with zero, while the
  bound of section 4 holds. A count above zero is not predicted, because the
  specification leaves the scrub's cycles free within its bound, and no
  top-level test makes a pass overrun. Most tests keep the AGE_PERIOD reset
  value of 100 and end before a fourth epoch advance, so the compare spans
  whole passes only in the tests that lower AGE_PERIOD or slow the timebase.
  incast_scrub_edge holds three periods 8 cycles above the bound, but whether
  its aged entries take scrub rewrites in the passes of its heaviest load is
  not seen at the ports.
* A sweep pass that first exceeds its limit in a restart cycle is reached at
  a flush's first clear cycle, at the end of an idle pass and with a GAP write
  that lowers the limit from two cycles before to two cycles after such a
  cycle (``make test-top_sweep_restart_full test-top_sweep_gap_full``). GAP
  writes at the end of a pass are tested only on lanes without descriptors,
  GAP writes at a clear only with the limit lowered for two cycles, and a GAP
  raise in a restart cycle is not tested.
* COMMIT_STAT.busy, COMMITS and GROUP_VALID are compared by the model only
  after a read has shown busy clear. The model finds the first free cycle F
  of a commit for COMMIT_WAIT but does not yet predict busy from it. The
  commit_elephant and commit_line_rate tests check the busy time of section
  6.2 of the specification for their own traffic.
* WB_DROP is compared exactly in every top-level test, and wbuf_drop fills
  the write buffers on purpose. The flowlet-store proof still assumes that no
  drop occurs, so the drop is covered by simulation only.
* The remote leaves of the fabric model keep a metric for each uplink, pick
  feedback from it, and keep the feedback pairs of the block's responses,
  from which they choose their uplinks toward the block. They run only this
  table and feedback behaviour, not the full reference model.
* A remap never sees a total weight W above 945, because its slot member is
  down, so W from 946 to 960 is reached only by the unit tests of the modulo
  and the weighted select.
* APB completes at most one write every second cycle, so WEIGHT strobes in
  consecutive cycles are driven only by the chg_tables unit bench, which
  drives the weight vector and its strobe directly. The top-level tests reach
  back-to-back transfers, one value of W every second cycle.
* weight_ties raises no congestion, so its own check assumes that every live
  member ties. Tied sets narrowed by congestion, and the rule that a granted
  request whose decision does not use the tile result still changes the tie
  state, are checked by the model alone (weight_random, cong_cases, random).
