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
     - Every entry is visited within (4095 - gap) / 2 quanta, and an
       overrun is counted and raised.
     - ``flt_unit`` wrap case, ``top_idle_wrap`` (idle past the wrap at
       64 ns and gap 3072 under full traffic), ``top_wrap``
   * - DR9
     - At a 1.024 us quantum and a gap of 10, a packet 9.3 us behind the
       previous one computed age 10 and started a new flowlet.
     - medium
     - A hit needs age <= gap. The sweeper clears only entries that could
       wrap before its next visit, and those are stale under any gap.
     - ``top_gap_phase`` (gap - 1 to gap + 1 quanta at 16 phases),
       ``top_gap_edge``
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
