========================
Asansol-LB design review
========================

1 Scope
=======

The plan of the block was reviewed before design work, and again later, by
reviewers who had only the requirements and the plan. Each review worked
concrete cases through the plan cycle by cycle and reported only faults that
it could show with a failing case. The plan was fixed for every finding, and
the specification (``doc/interface.rst``) states the fixed behaviour.

2 First review
==============

The findings of the first review are given in the table below. Severity is
high where a flow is reordered or a decision is wrong in normal traffic.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR1
     - Two packets of a new flow one cycle apart in one lane both started,
       because the second looked up before the first was tracked, and took
       different tiles. A refresh right behind a collision could also erase
       the contended bit.
     - high
     - Every packet is classified in cycle t+15 against the entry as left by
       every older packet of the lane, taken from the write broadcast.
       Packets with an older packet of the same index within 8 cycles never
       request a tile. Writes are whole entries.
     - ``top_burst`` (all gaps 0 to 14), ``top_review_cases`` (every
       spacing 1 to 9), ``flt_unit`` (every spacing 1 to 15),
       ``formal-flt``
   * - DR2
     - A hit whose path fell at t+6 became a start and took uplink 9 while
       the next packet, already classified, took uplink 10. A one-cycle flap
       split a flow the same way.
     - high
     - Classification in cycle t+15 sees the first packet's new path. A
       dependent packet that finds its path down takes the hash path.
     - ``top_burst`` flap sweep (1, 2 and 8 cycles at every offset)
   * - DR3
     - With slot member 2 down and dividend 7, a flow of group {1,2,3,4}
       was remapped to 3, and losing uplink 1 moved it to 4 while 3 was up.
     - high
     - None possible without per-flow state, because the live select is
       prescribed. The guarantee is scoped to flows whose slot member is up
       and the move is listed as a limit. Flowlet entries protect tracked
       flows.
     - member-loss checker in every top-level test, ``top_member_loss``
       (shows the listed move and a tracked flow that stays)
   * - DR4
     - Four arrivals in one cycle to one bank and column of the to-leaf
       table lost three writes and their change bits.
     - high
     - A merging queue of four writes in front of every column macro. Only
       a full queue drops, and the drop is counted.
     - ``ctb_random`` (four writes a cycle, every read checked),
       ``ctb_queue`` (one queue filled, drops counted)
   * - DR5
     - A pick cleared a change bit set by an arrival one cycle after the
       pick read the entry, so the new value waited for a refresh.
     - medium
     - A pick's clear is cancelled when an arrival wrote the entry after the
       pick read it.
     - ``top_pick_dr5`` (an arrival at every offset of -1 to 5 cycles from
       the pick, followed by picks in every cycle or one later pick),
       ``top_random`` (arrivals and picks on one entry in the same and
       adjacent cycles)
   * - DR6
     - Two starts in one cycle to leaves 8 and 16 shared one read port, so
       the second took the hash path.
     - medium
     - One from-leaf copy per tile, both written by every update.
     - ``top_cong_cases`` (two starts a cycle to one leaf bank),
       ``sel_directed``, ``top_t1``
   * - DR7
     - The remap modulo as a 16-step remainder chain took about 9.6 ns in a
       5.8 ns budget.
     - high
     - Quotient from a reciprocal table, one multiply, subtract and
       correction.
     - ``chg_mod`` (every dividend and count), ``formal-chg_select``,
       ``make synth``
   * - DR8
     - At a 64 ns quantum and a gap of 3072 an entry visited at age 3071 was
       not visited again before its age wrapped, so a flow idle for 262 us
       kept its path.
     - medium
     - Every entry older than the clear age, the larger of the gap and
       2047 quanta, is cleared, and each pass must end within half of
       4095 less the clear age, because two visits of one row can be two
       passes apart. An overrun is counted and raised.
     - ``flt_unit`` wrap case, ``top_idle_wrap`` (idle past the wrap at
       64 ns and gap 3072 under full traffic), ``top_wrap``
   * - DR9
     - At a 1.024 us quantum and a gap of 10, a packet 9.3 us behind the
       previous one computed age 10 and started a new flowlet.
     - medium
     - A hit needs age <= gap. The sweeper clears only entries older than
       the clear age, and those are stale under any gap.
     - ``top_gap_phase`` (gap - 1 to gap + 1 quanta at 16 phases),
       ``top_gap_edge``, ``top_class_edge``
   * - DR10
     - A seed write under traffic changed every flow's index and slot. A
       flush moves flows too.
     - medium
     - Seeds and quantum are staged and used from the next init. Flush and
       commit are the documented exceptions to the reorder invariant.
     - ``hash`` (seed-load boundary), ``top_seed_flush``
   * - DR11
     - A flush cleared the member shadow, so the next one-slot edit and
       commit loaded 255 zero slots.
     - medium
     - The shadow is cleared after reset only.
     - ``top_shadow_flush``
   * - DR12
     - At full load with 5% starts at least one tile is enabled in about
       18% of cycles, so the selector figure depended on its definition.
     - note
     - Selector use is the tile-enable cycles of both tiles over twice the
       cycle count. Maintenance reads are counted apart.
     - ``top_t3`` prints both definitions

3 Second review
===============

The second review read the plan and the requirements only. Every case below
held for the plan as written. The table gives each case with its outcome in
the present design.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R2.1
     - Flows A and B share an index. A1 starts, B1 collides one cycle later,
       A2 follows. A2 matched B1 (another tag), was treated as a plain hit
       before A1's path existed, and B1's contended write, formed before
       A1's path, left a wrong path in the table.
     - high
     - Classification and writes use the entry as left by every older
       packet (section 5.2 of the specification), so B1 sees A1's install
       and A2 sees B1's contended write with A1's path.
     - ``top_review_cases`` case 1
   * - R2.2
     - Flow B of group 2 matched the 31 hash bits of a fresh entry of group
       1 and was sent to an uplink outside group 2.
     - high
     - A tag match whose path is not a member of the packet's group is a
       collision, so the packet takes its own group's hash path.
     - ``top_review_cases`` case 2
   * - R2.3
     - A start with no live member installed a valid entry with a filler
       path, which later packets kept after the members recovered.
     - high
     - A no-path decision never writes.
     - ``top_review_cases`` case 3
   * - R2.4
     - The third packet of a new flow found the path down in its own
       snapshot but had no member word for the hash path.
     - high
     - Every packet reads its own member word and computes its own hash
       path.
     - ``top_review_cases`` case 4
   * - R2.5
     - A packet following a colliding packet of its flow took a new hash
       path when that path fell and overwrote the other flow's fresh entry.
     - high
     - The follower is classified against the entry, finds the other flow's
       fresh entry and collides, so it never installs.
     - ``top_review_cases`` case 5
   * - R2.6
     - A pick read a to-leaf entry while an arrival for it waited in the
       write queue, and its clear then erased the arrival's change bit.
     - medium
     - Rule for the to-leaf table: a pick's clear is cancelled when any
       arrival for the entry was not visible to the pick's read, queued
       ones included.
     - ``top_pick_queued`` (the arrival fourth of four in one column queue,
       read by picks at every cycle of -3 to 5 from the arrivals)

4 Findings in the built design
==============================

The findings below were shown on the built design and its checks rather
than on the plan. Each is given with the case that fails without its fix and
with the test that must fail on the design before the fix.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R3.1
     - Each lane repeats one flow in every cycle, in a group other than the
       committed one and with its slot in member macro 3. The replica write
       of macro 3 never finds a cycle that the lane leaves free, so
       COMMIT_STAT.busy stays set and every later COMMIT is refused.
     - high
     - A lane that reads the group and macro of its previous descriptor
       reuses that member word and leaves the macro free. Busy then ends by
       cycle C+N+9 when every lane leaves every macro free once in N cycles
       (section 6.2 of the specification).
     - ``top_commit_elephant`` in every build (16 commits with one flow a
       lane, N = 1, and two flows in two macros, N = 2), which ends at its
       cycle watchdog on the design before the fix
   * - R3.2
     - One arrival a cycle to leaf bank 5 and column 2 keeps that queue
       writing in every cycle, so the scrub never gets the macro. A metric 7
       left in the column reads as fresh again 16 epochs after its write, and
       SCRUB_OVR counts.
     - high
     - Scrub cycles (c mod 8 = 7) in which no from-leaf queue writes
       (section 8.4). The model holds its queues in the same cycles.
     - ``top_scrub_saturate`` (26 epochs at AGE_PERIOD 2, every choice
       checked by the model, rotation over the column at ages 16 to 23,
       SCRUB_OVR zero)
   * - R3.3
     - The T3 workload drew new flows at random, so the continuation of the
       run was not held at 95% and the 9.93% selector figure depended on the
       draw. At exactly 95% four lanes start 0.2 flowlets a cycle, which fill
       two tiles 10% of the time, and a tile enabled for a hit or a follower
       would have passed unseen.
     - medium
     - The workload opens exactly one new flow in 20 descriptors of each
       lane, and prints the continuation and the tile cycles per start.
       TILE_USE and ROW_READS must equal the starts granted by the model.
       The figure has no margin below the 10% target at this load.
     - ``top_t3``
   * - R3.4
     - A mutant table that did not parse gave an empty mutant list, and
       ``make mutants`` printed "0 passed, 0 failed" and passed. ``make
       formal`` passed with no runs and ``formal-flt`` with an empty task
       list, ``make coverage`` passed with missed cover points and missing
       logs, and ``summary.sh`` passed with no results.
     - medium
     - Each of these fails. ``make mutants`` also fails when the number of
       mutants run differs from the table's rows for the CI units less the
       waived ones.
     - broken copies of the mutant table, the unit list and the formal files
       in a scratch tree (not part of CI)
   * - R3.5
     - The counters at 0x170 to 0x184 and interrupt bits 9 and 10 were
       missing from the register unit test and the header check, which still
       expected 0x170 and 0x174 to be unmapped. The bound checker compared
       the ``irq`` pin against 9 of the 11 interrupt bits.
     - low
     - The register model counts the pick, to-leaf and commit-wait inputs
       and sets bits 9 and 10, the header check lists the new names and
       checks the counter and interrupt layout, and the checker uses all 11
       bits.
     - ``csr``, ``csr_sat``, ``csr_hash_only``, ``csr_header``
   * - R3.6
     - Incast: every lane starts flows to one destination leaf, so both
       tiles read the same from-leaf bank in every cycle. The scrub of that
       bank never finds a free read port, its stamps wrap after 16 epochs
       and metrics that the leaf stopped reporting read as fresh again. On
       the design before the fix, seed 211 of ``top_incast`` shows about
       47,600 wrong decisions from cycle 2,453 on, SCRUB_OVR set, and one
       member never chosen at ages 18 to 23.
     - high
     - Tile 1 is refused a bank that both tiles have read in K = 5 cycles
       in a row (section 8.1), so a scrub read is held back by at most five
       cycles and a pass ends within 1,040 cycles under any load (section
       8.4). The rule depends on grants only, so the model predicts every
       refusal. Refusals count in TILE_OVF and TILE_RSV. K = 6 would let a
       row miss its scrub cycle, which the pass-time assertion shows.
     - ``top_incast`` and ``top_incast_pair`` (AGE_PERIOD 2, every decision
       and counter checked, SCRUB_OVR zero, ageing after the feedback
       stops), ``ctb_read_starve`` (two saturated columns with both tiles
       on their bank), ``sel_directed`` and ``sel_random`` reservation
       cases, the pass-time assertion without exception, the bank run
       assertion of the selector checker
   * - R3.7
     - A lane whose descriptors alternate between two groups in one member
       macro holds a commit busy. The bound of section 6.2 was stated for
       traffic with free cycles but not shown for traffic at line rate.
     - low
     - Section 6.2 states the line-rate case: at 200 Gb/s a lane and 84
       bytes a frame, N is at most 15 and a commit is busy for at most 23
       cycles. COMMIT_WAIT is predicted by the model.
     - ``top_commit_line_rate`` (48 commits, lane 0 at 0.913 descriptors a
       cycle alternating two groups in one macro, busy and COMMIT_WAIT
       checked)

5 Tile request timing
=====================

The tile requests formed in cycle t+8 are arbitrated in cycle t+9, and each
granted request reads the from-leaf row of its leaf in that cycle (sections
3.2, 8.1 and 8.4 of the specification). Reads in cycle F+8 of an init still
see the old contents. The change was reviewed by working the cases below
through the changed specification cycle by cycle, and only faults that could
be shown with a failing case are reported as such.

The cases are given in the table below. A case with severity "none" was
checked and found consistent.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Case
     - Severity
     - Fix or reason
     - Covered by
   * - T1
     - A feedback update and the row read of a start meet on one row. An
       arrival in cycle a enters its column queue in a+1 and reaches the
       macros in a+2, or in a+3 when a+2 is a scrub cycle. The read in t+9
       sees a macro write of t+8 and not one of t+9, so the last arrival
       seen is the one in t+6, or in t+5 when t+8 is a scrub cycle.
     - none
     - Agrees with section 8.5 (seen at the earliest by a read in a+3) and
       with the arrival and row read rule of section 11.
     - ``top_remote_read_cycle`` (macro writes in t+5 to t+11, directly
       and behind a scrub cycle)
   * - T2
     - A grant in the last cycle before an age tick. A tick in cycle c is
       seen from c+1, so a tick in t+8 is seen by the read in t+9 and one
       in t+9 is not. An entry written with metric 2 one epoch before the
       previous tick reads 2 before the tick and 1 after it.
     - none
     - The read takes the epoch of its own cycle, and local metrics are
       taken in the same cycle t+9.
     - ``top_remote_read_cycle`` (ticks in t+5 to t+11 at AGE_PERIOD 1)
   * - T3
     - A parity error on the row read. The tile, and with it the copy that
       is read, is known from the arbitration in t+9, the cycle of the
       read, so an error in one copy is seen only by starts granted that
       tile, and CTB_PERR counts once in t+9 for each such read.
     - none
     - A macro write of the entry in t+8 replaces the bad entry before the
       read, as for any other write.
     - ``top_ctb_parity`` (flips in one and in both copies, CTB_PERR and
       the interrupt checked), model-checked
   * - T4
     - An init that starts in cycle F. The descriptor in F-1 is still
       tracked, requests in F+7 and reads in F+8. With the earlier limit of
       F+7 this read fell into cycles F+8 to F+135, for which section 8.4
       gives no contents.
     - none
     - Section 8.4 now gives the old contents to reads up to F+8, and no
       tracked request is granted between F+9 and the end of the init.
     - ``top_remote_read_cycle`` (a start in F-1 whose row holds metric 5
       on one member, where a cleared row would tie at 0 and choose the
       other)
   * - T5
     - A reset while requests wait for arbitration. Descriptors in flight
       get no decision (section 10), so a request formed in t+8 and not yet
       arbitrated ends with its descriptor, and R and both tie pointers
       are 0 after the reset.
     - none
     - The extra stage holds no state that outlives its descriptor.
     - ``top_reset`` (full build), model-checked
   * - T6
     - A counter clear next to a grant. TILE_USE and ROW_READS now count in
       the arbitration cycle t+9, so a clear in cycle W keeps the grants of
       descriptors from W-8. The T3 test opens its window at W-7, as for a
       grant in t+8, and would count one start less than TILE_USE when a
       start falls in W-8. It passed with seeds 101 and 1 to 5, so no
       start fell in W-8 in those runs.
     - low
     - Test only. The T3 window should start at W+1 less the arbitration
       cycle. No design change.
     - ``top_t3`` (passes, the boundary cycle is not exercised)

6 Restructured stages
=====================

The lane now makes its freshness, tag and timestamp compares one cycle
early, against views of the flowlet store that give the value a stage
register will load at the next edge (``flt_entry_s7`` and
``flt_entry_s14``), and tests freshness against a window low end T-G and a
wrap flag formed over t+1 and t+2. Each restructured stage was worked
through cycle by cycle with the cases in the table below, and each case was
shown to fail on a scratch copy with the stage moved by one cycle.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Case
     - Severity
     - Fix
     - Covered by
   * - L1
     - A packet one cycle behind a packet of the same index that writes the
       entry. Its freshness, tag and timestamp compares are made in t+14,
       against the entry that s15 loads next and against the first
       packet's write, and one of them is picked in t+15. Taken one cycle
       late, the second packet is classified against the entry before the
       write, so a refresh reads as a start or a collision and the flow can
       move.
     - high
     - The flowlet unit gives the value s15 loads at the next edge, with a
       broadcast select registered from the s15 write enable, and the
       forward select ``flt_fwd_s15``. The forwarded candidate takes T and
       the tag of the packet ahead after a start or a hit, and the entry's
       own fields after a collision. The no-path rule enters the write
       enable per class.
     - ``lane_flt`` (classes, decisions and events against a cycle model,
       ``a_fresh_s15``, ``a_tag_s15``, ``a_ts_new_s15``), ``flt_unit``
       (``flt_entry_s14`` and ``flt_fwd_s15`` in every cycle),
       ``top_review_cases``, ``top_burst``
   * - L2
     - A packet whose entry was written by a packet of the same index 9
       cycles ahead, which is not a dependence. That write reaches s8
       through the broadcast in t+7, and the request's freshness and tag
       compares are made in t+7 against the value s8 loads next. Taken one
       cycle late, the request is formed from the entry before the write,
       so a tile is requested wrongly or missed.
     - high
     - ``flt_entry_s7``, with its broadcast select registered from the s15
       write enable. The status select and the request stay in t+8.
     - ``lane_flt`` (requests in t+9 against the model, ``a_fresh_s8``,
       ``a_tag_s8``), ``flt_unit`` (``flt_entry_s7`` in every cycle),
       ``top_cong_cases``
   * - L3
     - A packet at the edge of its gap. The gap is applied as a window low
       end T-G and a wrap flag, formed over t+1 and t+2 from the T and G of
       the packet's own cycle. A low end formed from the next cycle's
       timestamp moves the edge by one quantum whenever the timestamp
       steps.
     - high
     - The low end is split at bit 6 over two stages from the registered
       T and G, and the wrap flag is the borrow out of the top half.
     - ``lane_flt`` (gap changed at random about every 50 cycles),
       ``top_gap_edge``, ``top_gap_phase``
   * - L4
     - The lookup valid leaves the lane from two flops of its own. One
       flop short, the store looks up the index of the packet ahead.
     - high
     - Two reset flops fed from the s1 valid and tracked flag, not shared
       with the delay line.
     - ``lane_flt`` (``a_flt_valid``), every flowlet top-level test
   * - C1
     - A CMD write with CLEAR_CNT whose access phase ends in cycle W, next to
       counter events in W and W+1. The clear is now decided in the setup
       cycle and held in ten flop copies, each qualified by PSEL, PENABLE
       and PWRITE in the access cycle. Taken one cycle late, the counters
       would keep the events of W and read non-zero from W+1.
     - medium
     - The stored clear is set only by an accepted CMD write, with the
       same refusal checks as PSLVERR, and is cleared when the transfer
       completes. Three bound assertions check that the copies agree and
       that a clear comes exactly with an accepted CLEAR_CNT write.
     - ``csr``, ``csr_sat``, ``csr_hash_only`` (counters against the
       register model after every clear), ``top_bound_drops``,
       ``top_irq``. No copy with the clear moved by one cycle was run.
   * - Q1
     - A from-leaf or to-leaf queue drop in cycle d read with its setup
       cycle at d+4. The drops of each queue are now registered before the
       OR over the columns, and the drop of a queue is formed from its
       registered occupancy and the lane groups. The init clear acts on the
       queue registers and drops the events of its cycles after the drop
       registers. One cycle later, the read at d+4 misses the drop.
     - medium
     - The total latency of the drop count stays two cycles. A Yosys SAT
       check from reset, nine cycles deep, showed the new queue equal to
       the old one at every output.
     - ``top_bound_drops`` (reads CTB_DROP and TL_DROP at exactly four
       cycles), ``ctb_queue``, ``ctb_random``, ``top_pick_queue_fill``
   * - B1
     - Row reads by one tile in consecutive cycles on different banks. The
       row read in t+9 leaves the macros in t+10 and is taken from the
       eight banks by a one-hot copy of the read bank per column
       (``ctb_bank_hot_s10``), loaded from the bank bits of the read leaf
       at the end of t+9. Loaded one cycle late, the tile takes the output
       of the bank read one cycle before, or of a bank not read at all, so
       the choice is made on another row's metrics and CTB_PERR counts
       errors in words that were not read. Loaded one cycle early, it
       takes the bank of the next read.
     - high
     - The copies, one per column and tile, load at the same edge as the
       read enable ``ctb_rd_en_s10``. The bank is known only from the
       arbitration in t+9, so no earlier value exists to load from. The
       early move was run with the t+9 bank decoded without the register,
       which gives in t+10 what a copy loaded one cycle early would hold.
     - ``ctb_random`` and ``ctb_scrub`` (every row read against the table
       model), ``top_random``, ``top_cong_cases``, ``top_ctb_parity`` and
       ``top_incast`` (decisions against the model), ``top_smoke``
       (CTB_PERR and IRQ_STATUS). Each failed on a scratch copy with the
       copy loaded one cycle late and on one with it loaded one cycle
       early. ``ctb_read_starve`` passed with both moves, because both of
       its tiles read one bank in every cycle.
   * - B2
     - Picks of one lane in consecutive cycles on different to-leaf banks.
       The row read in a+1 comes back in a+2 and each lane takes it from
       the eight banks by a one-hot copy of the read bank per 64-bit word
       (``fbtx_copy_s2``), loaded from the a+1 leaf. Loaded one cycle
       late, the lane decodes the row of the pick before it; loaded one
       cycle early, the row of the pick after it. Either way the changed
       set, the metrics and the parity of another leaf's row answer the
       pick.
     - high
     - The copies, one per word and lane, load at the same edge as
       ``fbtx_leaf_q[2]``, from the bank bits of ``fbtx_leaf_q[1]``. The
       first copy also selects the read pointer.
     - ``fbtx_random``, ``fbtx_race`` and ``fbtx_dense`` (responses against
       the entry model, ``a_clear_distinct``), ``top_random`` and
       ``top_pick_refresh`` (pick responses against the model). Each
       failed on a scratch copy with the copy loaded one cycle late (from
       the a+2 leaf) and on one with it loaded one cycle early (from the
       pick port's own leaf).
   * - S1
     - The one-hot AND-OR select of one word from eight banks was written
       out at three places, in the row read of each tile (B1) and in the
       row decode and read-pointer select of each pick lane (B2), and each
       copy was kept in step with the others by hand.
     - low
     - One module, ``asl_onehot_mux``, with the word width and the number
       of ways as parameters, is instanced at each place. The one-hot
       copies stay where they were, with their keep attributes, and
       ``ctb_bank_hot_s10`` keeps its reset, so no flop changes.
     - A Yosys equivalence check (equiv_simple and equiv_induct, two
       cycles, macros as black boxes) showed the new ``asl_fbtx`` equal to
       the old one at all 22,682 matched signal bits. The loop index
       ``choice`` of ``asl_fbtx_pick``, which two always blocks write, was
       left out. The check of the whole ``asl_ctb`` did not finish in 20
       minutes, so its tile row select was checked in a wrapper (2,224
       bits). A scratch copy with one bit of the select's initial word
       set failed both checks. ``ctb_*`` and ``fbtx_*`` unit tests,
       ``top_pick_*``, ``top_remote_read_cycle``, ``top_cong_cases``,
       ``top_random``.
   * - P1
     - A changed pick accepted in cycle a clears its entry in a+4 with the
       metric that it read and the change bit clear. The parity of the
       cleared entry is formed in the pick port from the same a+4 metric
       (``fbtx_tl_clr_par``) and is written by the table as it comes.
       Taken from the lane's metric of the cycle before, the entry is
       stored with a parity error whenever the two metrics differ in
       parity. A later refresh pick of the entry then answers with
       feedback valid 0, counts in TL_PERR and raises the interrupt,
       although no macro bit has flipped.
     - medium
     - The parity and the metric of a clear are both taken from
       ``fbtx_metric_s4`` of the same lane in the same cycle, and the
       table forms no parity of its own on the clear path.
     - ``fbtx_random``, ``fbtx_race`` and ``fbtx_dense`` (every response
       and event against the entry model, and the macro words every 997
       cycles in ``fbtx_random``), ``top_random`` (pick responses against
       the model), ``formal-pick`` (``a_stored_reference``, good parity of
       the watched entry). Each failed on a scratch copy with the parity
       taken one cycle late and on one with it inverted.
       ``top_tol_parity``, ``top_pick_four``, ``top_pick_dr5`` and
       ``top_pick_queued`` passed with both changes. ``top_pick_refresh``
       (refresh picks of entries cleared by changed picks, with odd and
       even metrics, against the model with TL_PERR, IRQ_STATUS and the
       ``irq`` pin) failed on both copies at its first refresh of a
       cleared entry, and passes on the design.

7 Release changes
=================

The changes below close faults that stood between the design and a release
(W2 between the weighted groups and release 1.1). Each was worked through
cycle by cycle with the case in its row.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Case
     - Severity
     - Fix
     - Covered by
   * - W1
     - Two packets of one flow in one lane, one cycle apart, the first of
       which writes the entry. The write of the first was formed in the
       lane, crossed into ``asl_flt`` and came back as the forwarded entry
       view of the second in the same cycle, so one path crossed two unit
       boundaries. ``make timing-quick`` put about 1 ns of repeaters on it
       and missed by 311.7 ps.
     - high
     - The lane keeps its own last write (valid and entry, registered) and
       makes the forward select itself. ``asl_flt`` sends a registered
       same-index flag for s7, s14 and s15 one cycle ahead and takes the
       write from the lane's registers one cycle later, with its write
       broadcast and look-ahead views extended by one stage. Every signal
       between the two units now leaves a flop and meets at most a 2:1
       select on the other side, so no path crosses between them twice in
       a cycle. The latency, the one-packet-at-a-time behaviour of section
       5.2 and every counter are unchanged.
     - ``top_fwd_spacing`` (two packets of a flow at every spacing of 1 to
       14 cycles, and runs at spacings 1 and 2), ``top_burst``,
       ``top_review_cases``, ``lane_flt``, ``flt_unit``, ``flt_sweep`` and
       ``formal-flt`` (the lane's views and match flags against a reference
       memory). Each of the three top-level tests failed on a scratch copy
       in which the lane took the forwarded write one cycle early (the
       write being decided, or the s14 flag at s15) and on one in which it
       took it one cycle late (through one more flop), on a tag or
       timestamp assertion or a decision against the model.
   * - A1
     - AGE_PERIOD written as 1 at 320 MHz, with a from-leaf column
       saturated. One period is then one tick of 1.024 us (327 cycles),
       and a scrub pass that loses its cycles to queue writes can overrun
       it, so an entry's stamp can wrap and a stale remote metric reads as
       fresh. A period of 2 always ends a pass in time (section 8.4 of the
       specification).
     - high
     - A write whose merged field is 1 stores 2, and the register reads
       back the period in force. The register table states it.
     - ``csr`` (age period phase against the register model, the bound
       assertion ``a_age_period_not_one``), ``top_incast_age1`` (incast at a
       written period of 1 for at least 40 epochs, every decision and counter
       against the model, SCRUB_OVR zero), ``top_cov_regs`` (AGE_PERIOD read
       back after four writes with strobes, two of them merging to 1, in the
       builds with congestion). This load also keeps SCRUB_OVR at zero with a
       one-tick period, so a period of 1 in force is caught only by the
       read-back and by the decisions against the model.
   * - R1
     - A register access whose PADDR arrives 800 ps into the cycle. PADDR
       selected the read data of 35 counters and about 40 registers and
       every write enable in that cycle. ``make timing-quick`` put about
       2 ns of repeaters on PADDR[2] and missed by 786.9 ps at 686
       endpoints of ``asl_csr`` (led by ``csr_gap_lane``).
     - high
     - The address, a one-hot write select, the write data and the strobes
       are held from the setup cycle. A write completes with no wait state
       from the held copies. A read waits one cycle and takes its data
       through the held address (section 9.1). Range checks, busy flags
       and PSLVERR stay in the setup cycle. The counter read rule of
       section 9.2 is stated on the cycle that takes the data, so the
       counters keep their latency.
     - ``csr``, ``csr_sat`` and ``csr_hash_only`` (PREADY cycle, PSLVERR
       and read data of every transfer against the register model),
       ``a_read_waits_one`` and ``a_write_no_wait``, ``top_bound_drops``
       (CTB_DROP and TL_DROP read taking their data exactly four cycles
       after the last drop), every top-level test (reads against the
       model), ``gate-block`` and the second ``make timing-quick``.
   * - W2
     - A lane write in s16 to an index already held in the write buffer,
       in a cycle where that entry would be the first to drain. The entry
       must be held back so that the bank never takes the value the push
       replaces, so the push valid, which leaves a lane flop and crosses
       the block to ``asl_flt``, fed the drain eligibility, the first-entry
       select and a priority tree of the drained row and entry, and then
       the bank address. On the weighted netlist ``make timing-quick``
       placed lane 1 far from its flowlet banks and missed by 21.4 ps at
       the address of bank 7.
     - high
     - Every drain pick is made from registered state twice, with and
       without the entry at the push index, which is known early from a
       flop of ``asl_flt``. The push valid selects between the two one-hot
       picks, and the row and entry come from an AND-OR of the chosen
       pick. The drained entry, the banks and every counter are unchanged
       in every cycle.
     - ``formal-wbuf_equiv`` (the buffer against its revision before the
       change, every output and register, unbounded, and a copy with one
       pick's push select inverted fails), ``flt_unit``, ``flt_sweep``,
       ``lane_flt``, ``top_wbuf_drop`` (two builds), ``top_wbuf_drop_cong``,
       ``formal-flt`` and the second ``make timing-quick`` on the weighted
       netlist

8 Weighted groups
=================

The weighted groups of sections 6.3, 6.5 and 8.2 of the specification were
reviewed from their plan before design work, by a reviewer who had only the
requirements and the plan. The findings and their fixes are given in the
table below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - WG1
     - A weight delay line whose stages were enabled only by register
       writes, so that stage j held the vector of j writes ago. After a
       write of w0 = 8 and three more writes, the remap sum saw w0 = 8 and
       the select w0 = 1. Group {0, 1, 2, 3} with slot member 3 down and
       dividend 9 gave W = 10 and k = 9, no member matched the select's
       total of 3, and the encoder default (uplink 0) was chosen.
     - serious
     - Each descriptor takes one weight vector, in cycle t+7 with its
       status snapshot. Stage j of the shared delay line loads in the j-th
       cycle after a WEIGHT write, from a shift register of the write
       strobe, so it always holds the vector of j cycles ago. The remap
       sum reads stage 3, the tiles stage 5 and the select stage 7.
     - ``top_weight_writes`` (writes ending in t+4 to t+9 of a remapped
       descriptor and landing in t+8 to t+14, back-to-back writes),
       ``top_weight_random`` (all builds), ``chg_tables`` (strobes in
       consecutive cycles and in t+10 to t+14 of remapped descriptors), and
       the bound assertions that each delay stage holds the register value
       of its age and that the select finds a member whenever W is not 0
   * - WG2
     - One tie pointer and run count per tile, shared by every group.
       Group X {0..3} with weights 1, 2, 4 and 8 and group Y {4..7} with
       weights 1, all tied and alternating in one tile: X took uplink 0 in
       every choice, and a random interleave gave 49.8, 38.2, 11.3 and
       0.7% against the weighted 6.7, 13.3, 26.7 and 53.3%. Choices with
       a single minimum also moved the pointer.
     - serious
     - A tie pointer and a run count for each group in each tile, read in
       the cycle before the decision with the entry of the tile's own
       previous decision forwarded, and changed only by a choice among
       two or more tied uplinks. The rule applies at every weight.
     - ``top_weight_ties`` (exact shares over whole turns, alone, with two
       other groups interleaved and with two groups alternating),
       ``sel_directed`` and ``sel_random`` (forwarding between decisions of
       one group in consecutive cycles), ``top_weight_random`` and T2
       measured again (``top_t2``, 1.068)
   * - WG3
     - The remap modulo in t+11 and t+12 as before, with a 960-entry
       reciprocal lookup and a 16 x 16 multiply in one cycle (about 2.9 to
       3.2 ns) and the multiply back, subtraction and correction in the
       next (about 2.9 ns), at a 3.125 ns clock.
     - minor
     - W and the block sums in t+10, the reciprocal lookup in t+11, the
       quotient in t+12, the multiply back and subtraction in t+13, and
       the correction folded into the select in t+14.
     - Module synthesis estimates (t+12 about 1.2 ns, t+14 about 1.5 ns),
       and ``make synth`` with ``make timing-quick`` on the block, where no
       endpoint of the remap or the tiles fails (the block misses by 21.4 ps
       on a path between two units that did not change)
   * - WG4
     - A proof of the weighted select at 4 paths has one block of eight,
       so the block pick is never exercised. A select that picks the first
       block whose prefix is at most k (L = {0, 8}, W = 2, k = 1 at 16
       paths) chooses nothing, and the 4-path proof passes.
     - minor
     - The weighted select is proved at 16 paths (two blocks, k free
       below W) and the modulo at 4 paths.
     - ``formal-chg_select`` (the select at 16 paths and the modulo at 4
       paths, k-induction), ``chg_mod`` (every dividend for every W from 1
       to 960) and ``chg_wsel``

9 Adaptive gap
==============

The adaptive gap of section 12 of the specification was reviewed from its
plan before design work, by a reviewer who had the requirements, the plan and
the specification of release 1.1. The cases use a quantum of 128 ns,
STAMP_SHIFT 0, GAP_MIN 16 and GAP_MARGIN 8 quanta, and spine base delays of
0 to 12 us. The findings and their fixes are given in the table below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - AG1
     - A colliding flow judged an entry by its own short gap and evicted it
       inside the owner's gap. Flow f1 (leaf D1, G 102) installs uplink 56
       at T = 1000. Flow f2 (leaf D2, G 16, same index, other tag) at
       T = 1020 finds the entry stale by its own G and overwrites it, and
       f1's next packet at T = 1040 collides and takes the hash path with
       its path still up.
     - serious
     - A matching tag is a hit when the entry is younger than the
       descriptor's G, and another tag a collision when it is younger than
       GAP (section 5.3). Collisions last as in release 1.1.
     - ``top_skew_collide``, ``formal-flt`` (a free gap up to GAP for each
       descriptor), ``formal-lane_gap`` (the lane's class rule for the two
       gaps), ``lane_gap``, ``lane_flt`` and the flowlet invariant checker of every
       top-level test, which uses G of the later packet
   * - AG2
     - Empty, single-sample and single-path windows reported a skew of 0.
       After a flush the cleared entries looked like finished windows, so
       every source leaf was sent 0 and its gap fell to GAP_MIN against a
       true skew of 12 us. A source that sends one flow on one spine was
       reported the same way.
     - serious
     - A valid bit in each window entry, cleared by an init, by another
       STAMP_SHIFT and by a parity error, a mask of the path classes seen,
       and a result only from a window that saw at least SKEW_CLASSES
       classes (section 12.4).
     - ``top_skew_windows`` (flush in mid-traffic, one flow on one spine,
       windows below and at SKEW_CLASSES, a parity error in a window
       entry), ``skew_directed``, ``skew_random``
   * - AG3
     - Stamps chosen by a lane's response count locked onto one leaf. With
       STAMP_EVERY 2 and lane 0 alternating leaves A and B, A received only
       stamps and B only pairs, so A's feedback decayed and B could not be
       measured.
     - serious
     - One 4-bit response count for each destination leaf, kept in its
       pointer word and forwarded with the pointer (section 12.3).
     - ``top_skew_every`` (one lane alternating two leaves at STAMP_EVERY
       2, 4, 8 and 16), ``top_skew_random``, ``fbtx_random``
   * - AG4
     - A STAMP_SHIFT or quantum change rescaled stored reports. With the
       shift changed from 3 to 0 on every leaf at once, a stored report of
       12 turned a gap of 104 quanta into 20 for up to SKEW_AGE windows,
       and a flow idle for 4 us was reordered by 8 us.
     - serious
     - A STAMP_SHIFT change and every init clear all report freshness and
       empty the report queue, and window entries and results measured
       with another shift are not used. The specification gives the
       change procedure (section 12.1).
     - ``top_skew_shift`` (a STAMP_SHIFT write and a flush under traffic),
       ``gap_directed``, ``gap_random``, ``skew_directed``
   * - AG5
     - Stamps taken at the pick, on departure, miss the wait in the leaf's
       own uplink queue. A flow's first packet waited 30 us behind the 40%
       link, the second was decided 15 us later on an empty uplink and
       arrived 16.7 us ahead, and the measured skew never held the queue.
     - serious
     - The stamp is taken at the decision and shown on ``dec_stamp``, and a
       pick request carries the stamp of its packet on ``pick_stamp``,
       which a stamp response returns.
     - ``top_t5`` (the fabric carries ``dec_stamp`` with each packet and
       the weak link's queue), ``dec_stamp`` and every response word
       checked in every top-level test
   * - AG6
     - The budget assumed two-port macros with a write mask for every
       table and a result store in flops, about 32,000 cells. The 12-bit
       clamp add wrapped: a skew of 128 at shift 5 gave the gap GAP_MIN.
     - minor
     - The result, its pending bit and the response count sit in the
       spare columns of the pick pointer words. The shifted skew saturates
       at 4095 before the margin is added. The 128 x 64 register file has
       a bit write mask, so the gap tables take four macros for the lanes
       and one for the register read, with no read-modify-write copy.
     - ``top_skew_saturate`` (the largest skew at the largest shift),
       ``gap_directed``, ``gap_random``; ``make synth``: 13 more macros
       (within the budget) and 10.9% more cells (against about 3%, missed,
       mostly the age flops of ``asl_gap``)
   * - AG7
     - Windows counted in from-leaf epochs stop while AGE_PERIOD is 0, so
       no window closes and a stored report stays fresh for ever.
     - minor
     - Skew windows count the 1.024 us ticks themselves (section 12.4).
     - ``top_skew_age0``
   * - AG8
     - T5 as first written could not run or could not fail. A gap of
       200 us is 3,125 quanta at 64 ns, above GAP's limit, and T2's flow
       mix idles only 1.6 to 4.7 us, so with a 13 us gap every flow keeps
       its first path and nothing is reordered whether or not the feature
       works.
     - minor
     - T5 at a quantum of 128 ns, with idle times spread over 1 to 64 us
       and spine delays over 0 to 8 us, and both fixed-gap figures printed
       beside it.
     - ``top_t5``, ``top_t5_gap2``, ``top_t5_gap200``

The reviewer also checked, and found sound, that the gap table read and the
clamp fit before the classification, so the 16-cycle latency holds, that the
clock offset between two leaves cancels in hi - lo, with a rate difference of
200 ppm widening the spread by about 20 ns in a 102 us window, and that the
sweeper, the timestamp wrap and the post-init window can keep GAP because G
never exceeds it.

10 Repairs of the built design
==============================

The faults below were shown on the built design of release 1.2 by directed
cases at the top level and by a reading of the timing constraints. Each row
gives the case, the fix or the reason for none, and the test that fails on
the design before the fix.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - K1
     - CONG_EN set, GAP 400, lane 0 takes 40 new flows of flowlet bank 2
       one a cycle and then the same 40 again. The lookups keep bank 2
       busy, the buffer fills, 21 writes are dropped and 11 flows take
       another uplink on their second packet with every uplink up. At line
       rate 60 flows of one bank moved 22.
     - high
     - A start takes the congestion choice only when its write is covered
       by a free slot, and every dropped write marks its index for more
       than GAP quanta. Uncovered and marked starts fall back to the path
       that the stored entry gives, within the age limits of K7, or to the
       hash path (section 5.11 of the specification).
     - ``top_keep_drop``, ``top_keep_drop_line`` (also refresh writes
       dropped at GAP 3), ``top_wbuf_drop_cong`` with the reorder check
       that no longer excuses a dropped write
   * - K2
     - 64 ns quanta, GAP 1000. An entry is visited early in one pass at
       age 2401, under the clear age of 2548, and late in the next pass,
       with each pass within its limit of 1547 quanta. It has wrapped to
       age 302 by then and its flow keeps its path after 4,398 quanta.
     - high
     - The clear age A is the larger of GAP and 2047, and the pass limit
       (4095 - A) / 2, so that two passes and the clear age fit in the
       timestamp range.
     - ``top_sweep_wrap_pass`` (both builds with flowlets), the sweeper
       tests with the new limit, ``top_class_edge`` (visits at the clear
       age and one quantum past it), and ``top_t3`` with the clears of
       ended flows counted after a warm-up past the clear age
   * - K3
     - Power-up with random memory, four pick requests a cycle in cycles
       0 to 6. All 28 responses are feedback pairs read from rows that
       nothing has written, and SKEW_PERR counts power-up pointer words.
     - medium
     - Every pick read before cycle 136 after reset is not valid and
       answers with kind none, with no write and no parity count.
     - ``top_pick_reset`` (three seeds), ``top_reset``, ``fbtx_random``
   * - K4
     - A write-one-to-clear of GAP_DROP, SKEW_PERR or SKEW_LOST took effect
       a cycle after the other bits, so ``irq`` stayed high in W+2.
     - minor
     - Every clear takes effect in W+1, and a set that reaches the
       register in that cycle wins (section 9.3).
     - ``top_irq_clear_late``, ``csr`` (every bit, set and clear in each
       cycle around the write)
   * - K5
     - The synchronized reset of about 20,000 flops, the clock-gate
       enables and ``pick_ready`` were false-pathed in every run, so no
       recovery, removal or release path was timed.
     - medium
     - Only the chip pin into the synchronizer stays false-pathed. Every
       unit run takes ``rst_n`` with minimum and maximum input delays,
       and the reports give recovery and removal slack beside setup and
       hold. A registered reset stage in front of each unit instance
       keeps each unit's reset tree within the unit.
     - ``make timing-quick`` (block, every reset check met), the unit
       layouts of ``make pnr-UNIT`` made since (section 2.6 of
       ``doc/implementation.rst``)
   * - K6
     - CONG_EN set, GAP 400, member 0 of group 0 down. Lane 0 takes 40 new
       flows of flowlet bank 2 on slots of member 0, so each takes its
       remap path, uplink 6 falls five cycles later, and the same 40 flows
       come again. 12 installs are dropped and 9 flows whose first uplink
       stayed up take another remap member.
     - high
     - Each lane keeps a base and a standing vector. They follow the
       status only while the lane is settled, that is, no mark in the last
       8 cycles and no uncovered descriptor in the 17 cycles before the
       snapshot. Otherwise the remap divides over the base and walks up to
       the first member that has stood since the lane settled, and a
       member that returns is not used (sections 5.11, 6.3 and 6.4 of the
       specification).
     - ``top_remap_drop``, ``top_remap_return`` (slot member and other
       members returning and falling), ``top_remap_settle`` (the settle
       point), ``top_remap_flap`` (all with both builds with flowlets),
       ``chg_base``, ``lane_walk``, ``formal-walk``
   * - K7
     - GAP 400. Flow X is idle for 1,200 quanta, then a burst of new flows
       of another bank drops writes at X's mark, and X's packet 1,300
       quanta after its last one keeps its path. At GAP 1000 the same
       bursts keep the mark set, the sweeper leaves X's row at every visit
       and X keeps its path past the wrap.
     - high
     - A fallback keeps an entry only through the run of the entry's own
       run key, within G of the latest dropped hit write with that key
       (K16, K17), and the sweeper clears marked rows (sections 5.8 and
       5.11 of the specification).
     - ``top_mark_idle``, ``top_mark_wrap`` (both builds with flowlets),
       ``top_sweep_wrap_pass``, ``lane_flt`` (run times and limits),
       ``formal-lane_gap``
   * - K8
     - GAP 1, 64 ns quanta. A flow's second packet almost three quanta
       behind its first kept its path, because fresh allowed one quantum
       of lag in the stored timestamp.
     - medium
     - Fresh is a <= G and held a <= GAP again, and a hit writes whenever
       its quantum changed. T3 then misses its write target (0.2886
       flowlet writes a packet against 0.25).
     - ``top_gap_rule``, ``top_class_edge``, ``top_gap_phase``,
       ``top_fwd_spacing``, ``formal-lane_gap``, ``formal-flt``,
       ``top_t3`` (fails on the write target, a known failure)
   * - K9
     - The reorder check excused every move of a flow whose previous
       decision was a remap when the status or a weight changed between
       its packets, which hid K6.
     - medium
     - A move is excused that way only when no entry holds the previous
       decision: it was not tracked or was a collision.
     - the reorder check of every top-level test, ``top_remap_drop``
   * - K10
     - As K6, with the flows stored on uplink 3 first. Uplink 3 falls, the
       flows' remap starts to uplink 4 are dropped, uplink 3 returns, and
       the next packets find their first entries fresh on uplink 3 and move
       back to it.
     - high
     - A flowlet entry is kept only while its path is in the standing set,
       so an entry whose path fell and came back on an unsettled lane is a
       start, which takes the same remap path again (sections 5.3 and 6.4
       of the specification).
     - ``top_remap_back``, ``top_remap_flap`` (both builds with flowlets)
   * - K11
     - As K6 with every uplink but 0 up, weights 1, and a WEIGHT0 write of
       0x14111111 five cycles after the 40 flows instead of a fall. 22
       installs are dropped and 11 flows take another remap member, because
       the remap start divided by the weights of the later cycle.
     - high
     - Each lane keeps base weights from its last settled cycle, and the
       remap start divides over the base by them (sections 6.3 and 6.5 of
       the specification).
     - ``top_remap_weight`` (both builds with flowlets), ``chg_base``
   * - K12
     - Group 0 with only uplinks 0 and 1 up when lane 0 last settled.
       Uplinks 4 and 6 come up, 0 and 1 fall, 40 flows take uplink 4 by
       their remap paths with 24 installs dropped, and uplink 2 comes up.
       12 flows move to uplink 2, because with no standing member the walk
       ran over the live vector.
     - high
     - With no standing member the standing set comes from the uplinks
       that came up since the lane settled, which a descriptor that uses
       them closes into a reserve level that then only loses uplinks
       (section 6.4 of the specification, and K15).
     - ``top_remap_reserve`` (both builds with flowlets), ``chg_base``
   * - K13
     - GAP 400. Flow X's install lands, then lane 0 reads bank 2 in every
       cycle with new flows. X's packets 100 quanta apart are kept while
       its entry is under the clear age, and its packet 2,100 quanta after
       the install takes the hash path, because every later write of X was
       dropped and the fallback stops at the clear age.
     - high
     - A slot that no push has written for more than GAP quanta is
       expired, and a hit's write that finds the buffer full replaces the
       first expired slot, so the flow's entry is stored again (K18). The
       sweeper no longer spares a row because a slot holds it (sections
       5.8 and 5.10 of the specification). Runs that outlast the clear age
       are K16.
     - ``top_mark_refresh``, ``flt_unit``, ``flt_sweep``, ``lane_flt``
   * - K14
     - GAP 400. Flow X takes one packet and idles. From 10 quanta later
       lane 0 drops writes of new flows at X's mark in every cycle, and X's
       packet 1,300 quanta later keeps its path, because the run of that
       mark began while X's entry was fresh.
     - high
     - Only a dropped hit write starts a run and its run time. The writes
       of starts and collisions only mark their index, which still makes
       the next start take its hash path (section 5.11 of the
       specification). Runs of other flows at the same mark are K17.
     - ``top_mark_stale`` (both builds with flowlets), ``lane_flt``
   * - K15
     - As K12, with uplinks 8 to 63 up at the settle. The first 40 flows
       close the reserve with uplinks 4, 6 and 8 to 63. Uplinks 4 and 6
       fall and 2 and 3 come up, 40 other flows take uplinks 2 and 3 with
       24 installs dropped, and uplink 0 comes up. 7 of them move to
       uplink 0, because the reserve, held up by other groups' uplinks,
       never opened again and the walk ran over the live vector.
     - high
     - The reserve is a list of up to four closed levels beside an open
       level that holds the uplinks up in neither U nor a closed level. A
       descriptor that takes its standing set from the open level closes
       it into a new level, and a level is removed when all its uplinks
       are down, so other groups' uplinks no longer hold a group on the
       live vector. A lane that holds four levels does not add a fifth,
       which section 5.11 lists (sections 6.3 and 6.4 of the
       specification).
     - ``top_remap_level`` (both builds with flowlets),
       ``top_remap_reserve``, ``chg_base``
   * - K16
     - GAP 400. Flow X's install lands in bank 2, then lane 0 reads bank 2
       in every cycle with new flows, pausing 48 cycles twice a round so
       that the buffer drains and fills again with young installs. X comes
       every 100 quanta and its 20 hit writes are dropped. Its packets from
       2,100 quanta after the install take the hash path, because the
       fallback stopped at the clear age. A run longer than 4096 quanta
       and a gap that falls during a run did the same.
     - high
     - The run keeps the timestamp of the latest dropped hit write of its
       key, and the fallback keeps a flow's own entry while that is no
       more than G behind, whatever the entry's age and valid bit, with
       the run age counted past the wrap (section 5.11 of the
       specification).
     - ``top_run_long`` (both flood forms, a run past 4096 quanta and a
       gap that falls during a run), ``lane_flt``, ``flt_unit``,
       ``formal-lane_gap``
   * - K17
     - GAP 400. Flow X (index 0) takes one packet and idles, and four
       flows Z1 to Z4 of bank 2 at X's mark have every hit write dropped
       from 19 quanta later while a flood keeps the buffer full. X's packet
       1,300 quanta later keeps its path, because the run at its mark
       belonged to other flows.
     - high
     - Runs are kept per run key, an 8-bit fold of the flow's index and
       tag, and an entry is kept by the run of its own key only. Flows
       whose keys fold to the same 8 bits still share a run, which section
       5.11 lists.
     - ``top_run_alias`` (both builds with flowlets), ``lane_flt``
   * - K18
     - GAP 16. Flow X's install sits in a slot that does not drain. X comes
       again at age 16 in the last cycles of a quantum and reads the slot,
       another flow's hit write then replaces the slot as expired, and X's
       own hit write is dropped. X's later packets take the hash path.
     - high
     - A slot is not expired while a descriptor that has looked up its
       index has not yet pushed its write (section 5.10 of the
       specification).
     - ``top_wbuf_pin``, ``flt_unit``
   * - K19
     - Lane 0 drops hit writes under a flood. A new flow at an index whose
       entry was never written finds the key of that index with a zero tag
       in another flow's run, so its fallback start is a collision and
       installs nothing.
     - medium
     - Not mended. Taking the run tests only for written entries would mend
       it (section 5.11 of the specification lists the case).
     - ``top_wbuf_drop`` (both builds with flowlets) and
       ``top_wbuf_drop_cong``, known failures
   * - K20
     - As K19, the collision's write keeps the old timestamp of the empty
       entry, its slot expires at once and is replaced, and the flow's next
       packet, covered and unmarked, takes a congestion choice inside its
       gap with its path up.
     - high
     - Not mended. A slot that ages from its last push rather than from the
       entry's timestamp would keep the contended write (section 5.11).
     - ``top_remap_flap_full``, a known failure
   * - K21
     - A flow's own entry is stale, its fallback start takes the hash path
       and the install is dropped, a flow with the same run key then has a
       hit write dropped, and the flow's next packet is kept on the path of
       its stale entry.
     - high
     - Not mended. A floor per key, the earliest timestamp at which the
       entry of the run's first drop was fresh, would keep a young run from
       reviving an entry that was stale when it began (section 5.11).
     - ``top_remap_flap`` (both builds with flowlets), known failures
