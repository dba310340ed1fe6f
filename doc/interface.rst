=====================================
Asansol-LB interface specification
=====================================

1 Function
==========

Asansol-LB chooses one of 64 uplinks for each packet descriptor of one
800 Gb/s ingress pipeline of a leaf switch. Four lanes each accept one
descriptor per cycle and return a decision exactly 16 cycles later. No lane
stalls and no descriptor is dropped. Lanes are independent: each owns its
flowlet table, and they share the group tables, the congestion tables and the
two congestion selector tiles.

A descriptor whose flow is inside a live flowlet keeps the flowlet's path. A
descriptor that starts a flowlet takes the least congested live member of its
group when a selector tile is free, and the consistent-hash path otherwise.
Congestion is the larger of a local estimate for the uplink and a remote metric
for the destination leaf and path, learned from fabric feedback.

The block has one clock, ``clk``, at 320 MHz, and the APB interface runs on it.

1.1 Builds
----------

Two top-level parameters select the build. Three builds ship, with identical
ports and latency.

The builds are listed in the table below.

=============  ===========  ==================================================
ASL_CONG       ASL_FLOWLET  Build
=============  ===========  ==================================================
1              1            full build (file list ``rtl/asl_full.f``)
0              1            flowlets and consistent hashing
                            (``rtl/asl_hash_flowlet.f``)
0              0            consistent hashing only (``rtl/asl_hash_only.f``)
=============  ===========  ==================================================

``ASL_CONG = 1`` with ``ASL_FLOWLET = 0`` stops elaboration. In a reduced
build the inputs of removed units are ignored, the registers of removed units
read as zero, and pick requests are answered with the feedback valid bit low.

2 Ports
=======

The four lanes of each interface are packed into flat vectors with lane 0 in
the low bits. All inputs are sampled on the rising edge of ``clk`` and all
outputs except ``pick_ready`` are driven from registers. ``pick_ready``
depends on the pick requests of the same cycle (section 8.7).

The ports are listed in the table below.

==============  =====  =====  ===================================================
Port            Dir    Width  Description
==============  =====  =====  ===================================================
clk             in     1      clock
rst_n           in     1      asynchronous reset, active low
desc_valid      in     4      descriptor valid, one a lane
desc_key        in     512    flow key, 128 bits a lane
desc_group      in     32     group, 8 bits a lane
desc_leaf       in     40     destination leaf, 10 bits a lane
desc_len        in     56     length in bytes, 14 bits a lane
dec_valid       out    4      decision valid
dec_uplink      out    24     uplink, 6 bits a lane
dec_kind        out    12     decision kind, 3 bits a lane (section 7)
dec_stamp       out    36     stamp of the descriptor's cycle, 9 bits a lane
                              (section 12.1)
uplink_up       in     64     uplink status, 1 = up
tx_valid        in     4      transmit event valid
tx_uplink       in     24     transmit event uplink
tx_bytes        in     56     transmit event length in bytes
arr_valid       in     4      fabric arrival valid
arr_shim        in     128    arrival shim, 32 bits a lane
pick_valid      in     4      pick request valid
pick_ready      out    4      pick request ready
pick_leaf       in     40     pick destination leaf
pick_uplink     in     24     uplink that will carry the feedback
pick_stamp      in     36     stamp of the packet that will carry the
                              response, 9 bits a lane (section 12.1)
rsp_valid       out    4      pick response valid
rsp_shim        out    128    response shim
psel..pslverr                 APB4 slave, 12-bit byte address, 32-bit data
irq             out    1      interrupt, level, active high
==============  =====  =====  ===================================================

Descriptors, transmit events and arrivals are valid-only. ``pprot`` is
ignored.

3 Timing
========

3.1 Cycle numbering
-------------------

A descriptor is *in cycle t* when ``desc_valid`` is high at the rising edge
that ends cycle t. Its decision is valid in cycle t+16, on the same lane.
Every other rule below names cycles in the same way. A register written by an
APB transfer whose access phase ends in cycle W holds the new value from cycle
W+1, and the *value in cycle c* of a register is the one it holds during
cycle c.

3.2 Values taken per descriptor
-------------------------------

The values in the table below are fixed for each descriptor at the cycle
shown.

=====================  =======  ============================================
Value                  Cycle    Source
=====================  =======  ============================================
timestamp T            t        timebase (section 5.6)
GAP                    t        GAP register
stamp                  t        stamp of the cycle (section 12.1)
adaptive gap inputs    t+1      ADAPT_EN, report of the destination leaf and
                                its freshness, STAMP_SHIFT, GAP_MIN and
                                GAP_MARGIN (section 12.6)
tracked                t        init not busy and ``ASL_FLOWLET = 1``
window                 t        post-init window flag (section 5.7)
congestion enable      t        CTRL.CONG_EN and ``ASL_CONG = 1``
seeds                  t        active seeds (section 4)
group contents         t        committed state (section 6.2)
status snapshot S      t+7      ``uplink_up & ~ADMIN_DOWN``
base B, standing U     t+7      the lane's base and standing vectors
                                (section 6.4)
base weights wB        t+7      the lane's base weight vector (section 6.5)
reserve levels         t+8      the lane's closed reserve levels
                                (section 6.4)
weights w              t+7      WEIGHT registers (section 6.5)
local metrics          t+9      estimator metric vector (section 8.3)
remote metrics         t+9      from-leaf row read (section 8.4)
=====================  =======  ============================================

The snapshot S is the only uplink status of its own cycle that the descriptor
uses, and every vector that it takes is used only together with S, so an
uplink whose status bit falls in cycle f is never chosen by a decision valid
after cycle f+8. The remap uses the base weights wB and the tie rule of the
tile uses w, and the two are equal in a settled cycle.

4 Hashes
========

Each lane computes two CRC-32 values of the 16 key bytes with the reflected
polynomial 0xEDB88320, as zlib's ``crc32(seed, bytes, 16)`` does.

* H0 = crc32(SEED0, b0 .. b15) with b0 = key[127:120] and b15 = key[7:0].
* H1 = crc32(SEED1, b15 .. b0), the same bytes in reverse order.

A CRC is affine in its seed, so two seeds over the same bytes would give hashes
that differ by a constant. Reversing the bytes makes H1 another function of
the key. The fields are used as follows.

==============  ============  ================================================
Field           Bits          Use
==============  ============  ================================================
bank            H0[2:0]       flowlet bank
row             H0[13:3]      flowlet row
index           H0[13:0]      flowlet entry of the lane
tag             H0[30:14]     flowlet tag
slot            H1[7:0]       member slot of the group
dividend        H1[31:16]     remap dividend
==============  ============  ================================================

SEED0 and SEED1 are staging registers. Their values are copied to the active
seeds at the start of every init (section 5.5), so a descriptor in cycle t uses
the staging values of the last init that started at or before t.

5 Flowlets
==========

5.1 Entry
---------

Each lane has 16,384 entries, one per index. An entry holds the fields in the
table below. The table is cleared by every init.

=========  ==========  =======================================================
Bits       Field       Meaning
=========  ==========  =======================================================
11:0       ts          timestamp quantum of the last write
17:12      path        uplink of the flowlet
34:18      tag         H0[30:14] of the owning flow
35         inherited   path was installed from the hash path
36         contended   another flow collided with the entry
37         valid       entry holds a flowlet
38         parity      even parity over bits 38:0
=========  ==========  =======================================================

5.2 Processing order
--------------------

The tracked descriptors of one lane behave as if processed one at a time in
cycle order. Each is classified against the entry as left by every older
tracked descriptor of the lane. Lanes never share entries. A write dropped at
a full write buffer is the only exception (section 5.10), and section 5.11
gives what it does to the path of its flow.

5.3 Classification
------------------

For a tracked descriptor with timestamp T, gap G (section 12.6), tag and
standing set V (section 6.3), let a = (T - E.ts) mod 4096 be the age of
the entry E. E is *fresh* when E.valid is set and a <= G, and *held* when
E.valid is set and a <= GAP. The class is then:

* *hit* when E is fresh, E.tag equals the tag, E.path is a member of the
  group and V[E.path] is set;
* *start* when E is fresh, E.tag equals the tag, E.path is a member of the
  group and V[E.path] is clear;
* *collision* when E is held and E.tag differs from the tag, or E is fresh
  and E.tag equals the tag but E.path is not a member of the group;
* *start* in every other case.

A matching tag is judged against the descriptor's own gap G, and an entry of
another flow against GAP, the largest gap that any descriptor can have. An
entry is therefore never evicted inside its owner's gap by a descriptor with
a shorter one. Without the adaptive gap G equals GAP and the two tests are
one.

A path that is not a member of the group can only come from another flow with
the same 31 bits of H0, so it is treated as a collision and the packet takes
its own group's hash path.

The timestamp and the gap are in quanta and both times are rounded down. A
packet less than G quanta behind the previous one of its flow therefore
always finds the entry fresh, where G is the gap of the later packet, and a
packet more than G + 1 quanta behind finds it stale.

A start that is not covered by the write buffer, or whose index is marked by
a dropped write, is classified once more by the rules of section 5.11.

5.4 Writes
----------

The outcome of each class, and the write it makes, are given in the table
below. A no-path decision never writes. A write replaces the whole entry and
is visible to every younger descriptor of the lane, unless it is dropped
(section 5.10).

=========  ===============================  =================================
Class      Decision                         Write
=========  ===============================  =================================
hit        E.path, kind keep                ts = T and valid = 1, only when
                                            E.ts differs or E.valid is clear
collision  hash path (section 6.3)          contended = 1, only when clear
start      tile result, kind congestion,    {valid, tag, path, ts = T},
           when the congestion choice       contended = 0, inherited = 0
           applies (section 8.1)
start      hash path otherwise              {valid, tag, path, ts = T},
                                            contended = 0, inherited = 1
=========  ===============================  =================================

5.5 Init and flush
------------------

An init starts in cycle 0, the first cycle after reset, and in cycle C+1
after a flush command written in cycle C. For an init starting in cycle F:

* descriptors in cycles F to F+2047 are not tracked. They read and write no
  flowlet entry and their decision is the hash path;
* descriptors before F are tracked against the table as it was, and their
  writes after F are discarded;
* the flowlet tables are empty for descriptors from cycle F+2048;
* the active seeds and quantum are loaded from SEED0, SEED1 and QUANTUM as
  they stand in cycle F-1 (their reset values for the init after reset);
* the from-leaf table is cleared (section 8.4).

STATUS.INIT_BUSY is set in cycles F to F+2047. A flush command while it is set
is refused. The group tables are not touched by a flush. The member shadow is
cleared after reset only.

A flush, a commit and a parity error in the flow's entry are the only events
that may move a flow to another path inside its gap while its path stays up,
apart from the dropped writes of section 5.11 in the cases given at its end.
Raising the gap adds one more case: a flow whose last packet came before the
raise and more than the old gap before its next one is started afresh.

5.6 Timebase
------------

The timebase counts nanoseconds in fixed point with 16 fraction bits. It is
zero in cycle 0 and grows each cycle by the CLK_PERIOD value of that cycle:
A(c+1) = A(c) + CLK_PERIOD(c). The timestamp in cycle c is bits [q+11:q] of
the integer nanosecond count A(c) >> 16, where q is the active quantum. The
quantum is 2^q ns with q from 6 (64 ns) to 12 (4.096 us).

5.7 Post-init window
--------------------

For a while after an init, flows still ride the hash paths that they took
during it. The window flag is cleared at every init start, is set in cycle
F+2048, when the tables become usable, and records that cycle's timestamp T0.
It stays set while (T(c) - T0) mod 4096 <= GAP(c), the GAP value of cycle c,
and clears in the first cycle where that fails, until the next init. A start
in a cycle with the flag set takes the hash path and installs it inherited.
The flag follows this rule in every build, and STATUS.WINDOW shows it.

5.8 Sweeper
-----------

Timestamps wrap every 4096 quanta, so an entry left idle long enough would
read fresh again. Each lane has a sweeper that visits the lane's entries in
bank cycles that the lane does not use and clears the valid bit of every
stale entry that has reached the clear age. For the GAP value of a cycle the
clear age A is the larger of GAP and 2047, and the pass limit L is
(4095 - A) / 2 rounded down, both in quanta. An entry older than A quanta is
cleared, and such an entry is stale because A is at least GAP. The fallback
of section 5.11 keeps an entry through its run whatever its age and valid
bit, so a clear changes none of its decisions either. Two visits of
one row are at most two passes apart, so while every pass ends within L
quanta an entry that was not older than A at one visit is at most
A + 2L <= 4095 quanta old at the next, and no entry wraps. The clear age
stays at 2047 or more for small gaps because every clear is a bank write and
younger stale entries are found stale by a lookup anyway. A sweep write is
cancelled when the lane looks up, writes or drains the entry after the
sweeper read it, so the sweeper changes no decision of sections 5.3 and
5.11 while GAP does not fall. A descriptor in flight when GAP falls below
2047 can find an entry cleared under the new clear age that its own GAP
still holds, and then starts a flowlet.

The rules below are given for one lane. They are exact for SWEEP_OVR and,
with section 5.10, for FLT_WRITES. Each lane's sweeper depends only on the
lookups, drains and clear of that lane.

Engines. The sweeper has one engine per bank. The engine of bank b visits
rows 0 to 2047 of its bank in order, which are the indices 8r + b for row r.
The eight engines advance independently, and a pass ends when all of them
have visited row 2047.

Free banks. Bank b is free for the sweeper in cycle c when all of these
hold:

* the lane's clear (section 5.10) does not run in cycle c;
* no lookup of the lane reads bank b in cycle c;
* no slot of the lane drains to bank b in cycle c.

Steps. In each cycle an engine is in one of the states of the table below,
which gives its action in a cycle c that is not a restart cycle (see Pass
below) and its state in cycle c+1. The next row is Read of row r+1, or Done
after row 2047.

=====  ======================================  ===========================
State  Action in cycle c                       State in cycle c+1
=====  ======================================  ===========================
Read   reads row r when bank b is free         Check after a read, else
                                               Read
Check  tests the entry read in cycle c-1       Write when it is expired,
                                               else the next row
Write  no write, when cancelled                the next row
Write  writes row r, when not cancelled and    the next row
       bank b is free
Write  waits, when not cancelled and bank b    Write
       is not free
Done   none                                    Done
=====  ======================================  ===========================

A row that is not written takes at least two cycles and a row that is
written at least three. An engine reads its next row only after the
current one is written or cancelled.

Expiry. The entry E read in cycle c-1 holds every drain, sweep write and
clear made to the bank before that cycle. In its Check cycle c, E is expired
when all of these hold:

* E has even parity (section 5.1);
* E.valid is set;
* (T(c-1) - E.ts) mod 4096 > A(c), where T(c-1) is the timestamp of the
  read cycle c-1 (section 5.6) and A(c) the clear age for the GAP value in
  cycle c.

The age is taken at the read cycle because the first tracked descriptor
that can read the cleared entry from the bank is the one of cycle c-1 (see
Cancel below). Its own age of the entry is then also above A, so it finds
the entry stale either way, even when the timestamp changes between cycles
c-1 and c.

An entry with a parity error is therefore never written by the sweeper,
and a later lookup still finds the error. The drop marks of section 5.11 do
not hold back a clear. The sweep write replaces E with
the same entry with the valid bit cleared and the parity bit recomputed.
Every other field, the contended bit included, is kept.

Cancel. For row r of bank b, with index i = 8r + b, read in cycle d, the
write is cancelled in a cycle c in Write when any of these holds:

* a tracked descriptor of the lane in cycles c-15 to c-4 has index i;
* the tracked descriptor of cycle c-16 has index i and writes (section 5.4),
  so its push falls in cycle c;
* a slot with index i drained in a cycle from d+1 to c-1.

The cancel test is made in every Write cycle, before the bank is tested, so
a write that waits for its bank can still be cancelled. A sweep write is not
cancelled by a slot that holds index i. That slot is newer than the bank's
entry, so it either drains later and replaces the sweep write, or is
discarded as expired (section 5.10), and then the bank holds no entry that a
lookup could take for fresh. A cancelled entry is next visited in the
following pass.

Pass. A pass restarts in every restart cycle. These are the cycles of the
clear, F+3 to F+2050 for an init that starts in cycle F, and every cycle in
which all eight engines are in Done. In a restart cycle no engine uses a
bank, whatever its state, and in the next cycle every engine is in Read of
row 0. In cycles F to F+2 the pass of the old table runs on, its writes are
counted, and the clear then overwrites them. After reset every engine is in
Read of row 0 with a pass count of zero, and the first restart cycle is
cycle 3, the first cycle of the clear of the init that starts in cycle 0.

Pass time. The pass count N(c) is the number of cycles c' with R < c' < c
whose timestamp differs from that of cycle c'-1, where R is the last restart
cycle before c. A change counts once whatever its size, and N stops at 4095.
A pass is over its time in the first cycle c of the pass that is not a
restart cycle and has N(c) > L(c), with L(c) from the GAP value in cycle c.
The pass is then counted once in SWEEP_OVR, even when the gap changes later,
and it runs on to its end. Cycle c+1 is the event cycle for the counter and
interrupt rules of sections 9.2 and 9.3. A pass that would first exceed its
limit in a restart cycle is not counted. SWEEP_OVR adds the passes of all
four lanes, so it can grow by four for one event cycle.

Writes counted. FLT_WRITES counts the bank writes of all four lanes. For
each lane it adds, for a cycle c, the drains of section 5.10 and the sweep
writes of that cycle, and eight for every cycle of the clear. A drain and a
sweep write of one cycle are in different banks and both count, and no drain
or sweep write falls in the clear. Cycle c+1 is the event cycle of the
writes of cycle c for the counter rule of section 9.2. An init therefore
adds 65,536 in event cycles F+4 to F+2051. A build with ``ASL_FLOWLET = 0``
leaves FLT_WRITES and SWEEP_OVR at zero.

Reset. In cycles 0 to 2, before the first clear, each engine reads row 0 of
its bank in cycle 0 and tests it in cycle 1. The row then holds its
power-up contents, so the engine may write it in cycle 2 and no rule
predicts whether it does. These writes add 0 to 32 to FLT_WRITES in event
cycle 3, and a model must take the difference from a read, which stays
constant until the next CLEAR_CNT. They are the only sweeper activity
before cycle 3 that shows outside the block.

Not guaranteed. The engines, the visit order and the timing of this
section describe this implementation so that SWEEP_OVR and FLT_WRITES can
be modelled, and software should not rely on them. A pass takes at least
4,097 cycles, two for each row and one restart cycle, and needs one free
cycle of each bank for every row and every sweep write, so heavy lookup
traffic on one bank can hold a pass beyond its time. The top-level test
``top_idle_wrap`` checks that SWEEP_OVR stays at zero under hashed traffic
on all four lanes at 64 ns quanta and a gap of 3072 (L = 511). When GAP is
raised above the clear age of the old value, an entry older than that
clear age and not older than the new GAP may already have been cleared
and then reads as a start.

5.9 Errors
----------

An entry with a parity error reads as an empty entry (all fields zero), is
counted in FLT_PERR and raises its interrupt. Only lookups that read the bank
(section 5.10) are counted, because a lookup served from the write buffer or
from a newer write never sees the bank's copy.

5.10 Write buffer
-----------------

Each lane writes its entries through a write buffer of 16 slots, numbered 0
to 15, into its eight banks. A slot holds one index and the entry to be
written there, and no two slots hold the same index. Each bank has one port,
and a lookup takes it before the buffer, so a buffered entry waits until its
bank is free. Every lane has its own buffer, and the rules below, which are
exact for WB_DROP, are given for one lane. The descriptor of cycle t has the
index H0[13:0] and the bank H0[2:0] (section 4).

The steps of a tracked descriptor are given in the table below. An untracked
descriptor reads no bank and makes no write.

=========  ===================================================================
Cycle      Step
=========  ===================================================================
t+3        lookup, which reads the bank unless a newer copy of the entry
           exists (see below)
t+16       push of the descriptor's write, when section 5.4 gives one
t+17       earliest drain of the pushed entry, and the cycle of a drop for
           the counter and interrupt rules of sections 9.2 and 9.3
=========  ===================================================================

Bank read. The lookup of a tracked descriptor of cycle t reads its bank in
cycle t+3 unless one of these holds:

* a tracked descriptor of the lane in cycles t-12 to t-1 has the same index;
* the descriptor of cycle t-13 has the same index and writes;
* a slot holds the index at the start of cycle t+3.

Expiry. A held slot is *expired* at the start of cycle c when all of these
hold:

* no push filled or merged into it in cycle c-1;
* (T(c-1) - ts) mod 4096 > GAP(c-1), where ts is the timestamp field of the
  entry that the slot held at the start of cycle c-1;
* no tracked descriptor of the lane in cycles c-16 to c-3 has the slot's
  index.

The descriptors of the last condition have looked up the index by cycle c
and have not yet pushed their writes. One of them may have found the entry
fresh at its own, earlier timestamp, and its write then still needs the
entry, of which the slot holds the only copy. A slot is therefore never
replaced under a descriptor that read it, and every lookup after the
replacement reads the bank's older entry instead.

Push. The write of the descriptor of cycle t is pushed in cycle c = t+16.
The outcome depends only on the slots as they stand at the start of cycle c
and on whether the write is the write of a hit (section 5.4), as given in the
table below, whose first matching row applies.

===================================  =========================================
Slots at the start of cycle c        Outcome
===================================  =========================================
a slot holds the same index          merge, the slot takes the new entry and
                                     no slot is added
at least one slot is free            the write takes the free slot with the
                                     lowest number
the write is a hit's, and at least   the write replaces the expired slot with
one slot is expired                  the lowest number, and the entry that
                                     the slot held is discarded without a
                                     count
otherwise                            drop, the write is lost, counted in
                                     WB_DROP, raises its interrupt and marks
                                     its index (section 5.11)
===================================  =========================================

Only a hit's write replaces an expired slot. A start or a collision whose
write is dropped keeps its path through the mark of section 5.11, so the
slots that expire are left to the flows that hold a path, and a burst of new
flows cannot take them. The slot holds the new entry from cycle c+1. The
discarded entry still reaches its bank when the slot drains in cycle c
(below), because the drain is chosen from the slots as they stand at the
start of the cycle. Otherwise it never does, and the bank keeps the older
entry of that index, or the sweeper's clear of it. Either way the bank then
holds no entry of that index younger than GAP quanta.

A write is dropped even when a slot drains in the same cycle, because a slot
that drains in cycle c is free only from cycle c+1. A merge is never dropped.
WB_DROP counts every dropped write of every lane.

Drain. In every cycle at most two slots drain, one for banks 0 to 3 and one
for banks 4 to 7. A slot is eligible in cycle
c when all of these hold:

* it is held at the start of cycle c;
* the lane does not read the slot's bank in cycle c;
* the push of cycle c does not merge into it (a push that replaces it does
  not stop it);
* the lane's clear (below) is not running in cycle c.

In each half of the banks the eligible slot with the lowest number drains.
Its entry is written to the bank at the end of cycle c, and the slot is free
from cycle c+1. The drain order therefore follows the slot numbers and not the
age of the entries. The sweeper uses only banks that neither a lookup nor a
drain uses in the cycle, so it never holds back a drain.

Dropped writes. A dropped write still reaches the descriptors that are in
flight behind it. The entry that a tracked descriptor of cycle t is classified
against is, in this order of precedence:

1. the entry as left by the youngest tracked descriptor of the lane in cycles
   t-12 to t-1 with the same index, which includes that descriptor's own
   write whether or not it is dropped;
2. the write of the descriptor of cycle t-13, when it has the same index and
   writes, whether or not it is dropped;
3. otherwise the entry that a slot holds for the index at the start of cycle
   t+3, or, when no slot holds it, the bank's entry, which holds every drain,
   sweep write and clear made before cycle t+3.

When no write is dropped or discarded, this is the order of section 5.2,
because a sweep write only clears an entry that every rule finds stale. After
a drop, a descriptor that falls under rule 3 sees the entry as if the dropped
write had never been made.

Init. The clear of an init that starts in cycle F runs on every lane in
cycles F+3 to F+2050. In those cycles a write due to be pushed is discarded
without a count, no slot drains, and every slot is free from the next cycle.
The writes of descriptors in cycles F-13 to F-1 are discarded in this way.
Writes pushed in cycles F to F+2 follow the rules above and can be dropped and
counted, and what they leave in the slots or banks is then cleared. No
tracked lookup falls in the clear, because the last tracked descriptor before
F looks up in cycle F+2 and the first one after the init in cycle F+2051.

Not guaranteed. The slot numbering, the drain order and the depth describe
this implementation so that WB_DROP can be modelled, and software should not
rely on them. The cycle in which an entry reaches its bank shows only in
FLT_WRITES, together with the sweeper's writes (section 5.8). No traffic is
guaranteed to be free of drops, and section 5.11 gives which flows keep
their path through them. The buffer fills only when lookups keep reading the
banks of the buffered entries for many cycles, as many flows of one bank can.
In the unit test
(``make test-flt_unit``) 100,000 cycles of a lookup and a write at a random
index in every cycle held at most 4 slots and dropped no write.

5.11 Cover and drop marks
-------------------------

A bank with one port cannot take a lookup and a write for every descriptor,
so traffic aimed at one bank fills the write buffer and drops writes. Three
rules keep a flow on its path when its write is lost. A start takes a path
that the table may lose only when the entry that its next packet will read
gives that path again. Every dropped write marks its index, so that the next
packet of the flow takes no new congestion choice. A dropped hit write also
starts a run, in which the flow keeps its path from its stored entry while
the age of that entry no longer shows the flow's last packet. The rules are
given for one lane.

Cover. The tracked descriptor of cycle t is *covered* when H + P <= 15,
where H is the number of slots held at the start of cycle t+7 and P the
number of tracked descriptors of the lane in cycles t-9 to t-1. Their pushes
are the only ones in cycles t+7 to t+15, so the write of a covered
descriptor always finds a slot and is never dropped.

Marks. The lane has two mark vectors, current and previous, of 256 bits
each. Bit m stands for every index whose bits [10:3] equal m. The vectors
have a roll time R and roll over in every cycle c from cycle 1 on, outside
the clear, with (T(c-1) - R) mod 4096 > GAP(c-1), where R is the value that
it holds in cycle c. At a roll-over previous takes current, current is
cleared, and R becomes T(c-1). The test is thus made on the timestamp and
GAP of the cycle before. A write dropped in cycle c sets the bit of its
index in current, after a roll-over in cycle c. In every cycle c of the
clear (F+3 to F+2050 of an init) both vectors are cleared and R becomes
T(c), and after reset both are clear and R is 0. A roll-over, a drop or a clear in cycle c
changes the vectors from cycle c+1. An index is *marked* in cycle c when its
bit is set in either vector as they stand in that cycle. A mark therefore
stays for more than GAP quanta after the drop that set it.

Runs. Each flow has a run key k of 8 bits, the XOR of H0[7:0], H0[15:8],
H0[23:16] and H0[30:24], so the key depends on the flow's index and tag.
The run key of an entry is the one formed from its index and E.tag. The lane
has two run vectors of 256 bits, current and previous, with one bit per key,
and a run time D[k] for each key. The run vectors roll over in the same
cycles as the mark vectors and are cleared with them. A hit's write (section
5.4) dropped in cycle c sets the bit of its entry's key in the current run
vector, after a roll-over in cycle c, and sets D[k] to T(c-16), the
timestamp of the descriptor that made the write, both from cycle c+1. The
writes of starts and collisions set no run bit and no run time. A key is *in
a run* in cycle c when its bit is set in either run vector as they stand in
that cycle, and D[k] is then the timestamp of the latest dropped hit write
with that key. D[k] is not cleared, and a key that is not in a run has no
run time.

For the tracked descriptor of cycle t and its entry E, the run age r is the
number of quanta from D[k] to the descriptor's timestamp T, where k is the
run key of E, and the run bits and D[k] are taken as they stand in cycle
t+5. A key leaves a run at the second roll-over after its last drop, so r is
below 8192 quanta, and it is taken as a true difference without the wrap at
4096 of section 5.3.

Settled. The lane is settled in cycle c when no index of the lane is marked
in any of cycles c-8 to c-1 and every tracked descriptor of the lane in
cycles c-24 to c-8 is covered. The lane is settled in every cycle from reset
until its first uncovered descriptor. A write can be dropped only if its
descriptor is not covered, and its mark shows from cycle t+17 until at least
the lookup of the flow's next packet inside its gap (see Marks above). The
lane is therefore not settled in any cycle from t+8 to t'+7, where t' is the
cycle of that next packet, and both packets take their hash path from the
same base (section 6.4).

Fallback. The tracked descriptor of cycle t whose class in section 5.3 is
start, and that is not covered or whose index is marked in cycle t+3, takes
the class below instead, against the same entry E, with r its run age:

* *hit* when E.tag equals the tag, E.path is a member of the group, V[E.path]
  is set, and the run key of E is in a run in cycle t+5 with r <= G;
* *collision* when E.tag differs from the tag, and E is held or the run key
  of E is in a run in cycle t+5 with r <= GAP;
* *start* in every other case, with the hash path.

The decision, the write and the counters then follow sections 5.4 and 7 for
that class. Such a descriptor never requests a tile (section 8.1). Neither
run test looks at E.ts or E.valid, so an entry that the sweeper has cleared
(section 5.8) is still kept through its run, and the hit's write then sets
it valid again.

The writes that can be dropped are therefore those of hits, collisions and
fallback starts. A start or a collision whose write is dropped keeps its path
through its mark alone: its next packet finds the same entry class and takes
its hash path from the same base (section 6.4). A hit's write is dropped only
when every slot is held and none is expired. Each packet of the flow that
comes less than G after the one before then finds its key in a run with
r <= G and keeps the path of its stored entry, however long its writes are
dropped and however its gap changes, because r counts from the flow's own
last packet. Another flow at its index finds the entry held through the same
run and collides instead of replacing it. The key holds the tag, so the
dropped writes of other flows at the same mark bit keep no idle entry, and
starts and collisions set no run, so a burst of new flows whose writes are
dropped keeps none either. A slot that its flow stops writing expires GAP
quanta after its last write, and the next hit write of the lane then takes
it, so the entry of a flow whose hit writes were dropped is stored again
once the buffer has room.

These cases can still move a flow whose path stays up, or keep an idle one:

* a flow whose install of a remap path is dropped moves when its path was
  taken from the open reserve level while the lane held four closed levels
  (section 6.4), and another member of its group then comes up;
* an idle flow whose start takes the fallback is kept past its gap while
  another flow with the same run key has a hit write dropped less than G
  before it, because the run vectors hold one bit and one run time per key.
  This needs two flows whose H0[30:0] fold to the same 8 bits, and the same
  holds for the collision of another flow with such an idle entry.
* an entry that was never written holds a zero tag, so it is held through
  the run of the key of its index with a zero tag, and a new flow at that
  index collides instead of installing. The collision's write keeps the
  entry's timestamp, so its slot expires at once and can be replaced, and
  the flow's next packet then finds no contended entry and can take a
  congestion choice inside its gap;
* a flow whose start took the fallback on its own stale entry, and whose
  install was dropped, takes back the path of that entry at its next packet
  when a flow with the same run key has a hit write dropped in between.

6 Groups and consistent hashing
===============================

6.1 Member tables
-----------------

Each of 256 groups has 256 slots, each naming one uplink. The members of a
group are exactly the uplinks that its slots name. Software writes a shadow
copy of the slots through the window registers and then commits a group, which
copies its shadow slots to the tables that the lanes read.

6.2 Commit and disable
----------------------

A COMMIT write in cycle C with op commit makes group g committed with the
shadow slots as they stand at the end of cycle C. Every descriptor in cycle
C+1 or later sees the new slots and members, and every descriptor before C+1
sees the old ones. A disable makes the group uncommitted from descriptors in
cycle C+1. Groups are uncommitted after reset. COMMIT_STAT.busy is set from
cycle C+1 until a commit has reached every lane (below), and for a disable
from cycle C+1 to C+8. GROUP_VALID shows either change from cycle C+9. A
commit completes in cycle F+9 (below) and a disable in cycle C+9, the first
cycle in which busy is clear, and that cycle is the event cycle of COMMITS and
COMMIT_DONE (sections 9.2 and 9.3). A COMMIT write while busy is set is
refused with PSLVERR. A commit made while the shadow is still being cleared
after reset loads the cleared slots, which all name uplink 0.

Each lane reads its own copy of the member tables, held in eight macros.
Macro m holds slots 32m to 32m+31 of every group, so a descriptor with slot s
reads macro s/32 (slot bits 7:5). A commit of group g writes each of the 32
lane macros once, and descriptors of group g are answered from the commit
buffer until the last write. The write to macro m of a lane goes in cycle t+8
for the first cycle t, from C+1 on, in which that lane leaves macro m free.
A lane leaves macro m free in cycle t when it has no descriptor in cycle t or
its descriptor meets one of these conditions:

* its slot lies in another macro;
* it belongs to group g;
* it has the group and macro of the lane's descriptor in cycle t-1, so it
  reuses the member word of that descriptor.

Let F be the latest of these first free cycles over all lanes and macros.
COMMIT_STAT.busy is set from cycle C+1 to cycle F+8 and is clear from cycle
F+9. Without descriptors F is C+1 and busy clears in cycle C+10. When every
lane leaves every macro free at least once in every N cycles, F is at most
C+N, so busy is clear by cycle C+N+9 at the latest and a commit is busy for
at most N+8 cycles. COMMIT_WAIT counts the cycles from C+9 to F+7, in which
at least one lane macro write waits for a read by its lane, which is F-C-1
cycles for each commit and none for a disable.

Descriptors that arrive at line rate meet this condition. A lane carries a
quarter of the 800 Gb/s pipeline, 200 Gb/s, and a frame takes at least 84
bytes on the wire, or 3.36 ns, which is longer than the clock period of 3.125
ns. When the descriptors of a lane are no closer together than the wire times
of their frames, at most 14 of them fall in any 15 cycles in a row. Every lane
then leaves every macro free at least once in every 15 cycles, so N is at most
15, a commit is busy for at most 23 cycles and adds at most 14 to COMMIT_WAIT,
whatever the groups of the descriptors.

A lane that reads a different word of one macro in every cycle, for example
a lane whose descriptors alternate between two groups whose slots lie in the
same macro, keeps the commit busy, and every later COMMIT write refused, for
as long as it does so. At line rate that lasts at most 14 cycles. Descriptors
delivered to a lane closer together than the wire times of their frames are
not covered by the line-rate bound.

6.3 Hash path
-------------

The live vector of a descriptor is L = S & members, and wB[m] is the weight
of uplink m in the descriptor's base weight vector (section 6.5). The
descriptor also takes the base vector B, the standing vector U and the
reserve levels of its lane (section 6.4), with BM = B & members and UM = U &
members. Its standing set V is UM when UM is not empty, and otherwise the
members that are up in the first reserve level that holds one. V never holds
an uplink that is down, and it is empty only when L is. A flowlet path is kept only while it is in V (section 5.3). The
hash path is:

* the slot member s = slots[H1[7:0]] with kind hash when U[s] is set;
* otherwise, when L is not empty, the remap member with kind remap;
* no path, kind no-path, when L is empty.

The remap member is found in two steps. The first gives the start o from the
total weight W of BM, the sum of wB[m] over the uplinks m of BM. With
k = H1[31:16] mod W and P(m) the sum of wB[j] over the uplinks j of BM below
m, o is the uplink m of BM with P(m) <= k < P(m) + wB[m], and o is s when BM
is empty. W is at most 960 (64 members of weight 15). The second step gives
the lowest uplink of V at or above o, or the lowest uplink of V when V has
none at or above o.

In a cycle in which the lane is settled, B and U equal S and wB equals the
weight vector w (sections 6.4 and 6.5). V is then L, the slot member is taken
exactly when it is up, o is a live member and the remap member is o. Each
live member thus takes w[m] of every W consecutive dividends. With every
weight 1, W is popcount(L) and the remap member is the k-th set bit of L
counted from bit 0.

A descriptor of an uncommitted group gets a no-path decision.

6.4 Member loss
---------------

Each lane keeps a base vector B and a standing vector U of 64 bits. In a
cycle in which the lane is settled (section 5.11) both take the status
snapshot S of that cycle. In any other cycle B keeps its value and U takes
U & S, so U holds the uplinks of the last settled cycle's snapshot that have
been up in every cycle since. Both are zero after reset. In the build
without flowlets every cycle is settled.

While a lane stays unsettled, its hash paths depend on the status only
through B, which does not change, and U, which only loses uplinks. A hash
path of kind hash stays while its slot member stays up. A remap path depends
on UM only at and below the path, counted from o, so it stays while the path
stays up and UM does not become empty. The base weights keep o when a WEIGHT
register is written (section 6.5). A member that falls moves only the flows
on it, to the next standing member above, and a member that comes back up is
not used by a hash path of the lane while UM is not empty. This is what
keeps the path of a flow whose install was dropped (section 5.11). For the
same reason a flowlet entry is kept only while its path is in V, so an entry
whose path went down and came back while the lane was unsettled does not take
back a flow that has moved on and whose later write was dropped.

Reserve levels. When every member of a group in U has gone down, its
standing set is taken from the lane's reserve levels. A lane holds up to
four closed levels C1 to Cn of 64 bits, in the order in which they were
closed. For a descriptor, the open level O = S & ~U & ~(C1 | ... | Cn) holds
the uplinks that are up and lie neither in U nor in a closed level, so an
uplink that comes up while the lane is unsettled stays in O until a level
that holds it is closed. The descriptor of cycle t takes the closed levels
as they stand in cycle t+8, with its own S and U. Its standing set V is the
first of these that is not empty: UM, then Ci & S & members for i = 1 to n
in order, then O & members. It *uses* O when it is valid, its group is
committed and V is taken from O.

In a cycle c in which the lane is settled, n becomes 0 from cycle c+1. In
any other cycle the levels change in two steps. First every closed level
takes Ci & S(c), and a level left empty is removed, the later ones moving
down in order. Then, when the descriptor of cycle c-8 used O and fewer than
four levels remain, O & S(c), with O as that descriptor took it, is added as
the last level unless it is empty. The levels are empty after reset.

A descriptor that uses O closes it in its own cycle, and a closed level only
loses uplinks, so a remap path taken from a level stays while it stays up,
as with U. A group moves to a later level or to O only when every member
that it had up in the earlier ones has gone down, which moves only flows
whose path went down. A level whose uplinks have all gone down is removed,
so the levels hold only uplinks that are up, and a level held up by the
members of other groups does not keep a group from closing O. When four
levels are held and a descriptor uses O, no level is added, and O can then
gain an uplink that comes up while flows hold paths taken from it (section
5.11).

In a settled cycle the hash path follows the live vector. A flow whose slot
member is live keeps it whatever other member is lost. A flow whose slot
member is down and that has no flowlet entry of its own (every flow of the
hash-only build, and a flow that collides) is spread by the live members, so
it can move again when another member of its group goes down. This follows
from the live select and is a limit of the design. Because the remap divides
by the total weight W, such a flow can also move when another member comes
back up or when the weight of a live member is written. It returns to its
slot member when that member comes back up and the lane is settled. A
tracked flow keeps its flowlet path while that path stands, and a flow whose
slot member is standing never moves for a weight write.

6.5 Weights
-----------

Each uplink p has a weight w[p] from 1 to 15, held in the WEIGHT registers
(section 9.1) and 1 after reset. The weight states the uplink's share of the
traffic of its groups. It is normally set in proportion to the uplink's speed
(1, 2, 4 and 8 for 100G, 200G, 400G and 800G) but is independent of the SPEED
code, so an uplink behind a degraded spine can be given less. Weights apply
in every build and may be written under traffic.

A descriptor takes the weight vector w in cycle t+7, with its status
snapshot, and uses it for the tie rule of its selector tile (section 8.2).
Its remap (section 6.3) uses the lane's base weight vector wB, taken in the
same cycle. In a cycle in which the lane is settled (section 5.11) wB takes
the weight vector of that cycle, and in any other cycle it keeps its value,
so wB and B always come from the same settled cycle. After reset wB holds
the reset weights. A WEIGHT write therefore never gives one descriptor two
vectors, even when it lands between the steps of a decision, and it changes
no remap start of a lane until the lane settles.

The slot path does not look at the weights. To spread the flows of a weighted
group whose members are all up, software gives member m about
256 * w[m] / Sw of the group's 256 slots, where Sw is the sum of the weights
of the group's members. The block does not check the slot counts.

7 Decision
==========

The decision of a descriptor is chosen in the order below; the first rule that
applies decides.

1. The group is uncommitted: no path.
2. The descriptor is not tracked: the hash path.
3. The class is hit: E.path, kind keep.
4. The class is collision: the hash path.
5. The class is start: the tile result when the congestion choice applies
   and the tile found a member, else the hash path.

The kinds are given in the table below.

=====  ==========  ============================================================
Code   Kind        Meaning
=====  ==========  ============================================================
0      keep        the flowlet path
1      congestion  the congestion choice of a selector tile
2      hash        the slot member
3      remap       the remap member (section 6.3)
4      no path     uncommitted group or no live member; the uplink field is 0
=====  ==========  ============================================================

8 Congestion
============

8.1 Tile requests and arbitration
---------------------------------

A tracked descriptor requests a selector tile in cycle t+8 when all of these
hold:

* congestion is enabled for it and the window flag was clear in cycle t;
* it is not *dependent*, which means that no tracked descriptor of the same
  lane with the same index was in any of the cycles t-8 to t-1;
* its class is start and the entry is not contended, where the class is taken
  from section 5.3 without the group member check and with the snapshot S
  in place of the standing set V;
* it is covered and its index is not marked in cycle t+3 (section 5.11).

A dependent descriptor is still classified exactly (section 5.2), but it
never requests a tile, so when it starts it takes the hash path. The member
check is left out of the request because the member word is read in the same
cycle, so a request can come from a descriptor that ends as a collision, and
its tile result is then unused. The standing set is not known in cycle t+8
either, so a descriptor whose entry's path is up but not standing ends as a
start without a request and takes the hash path.

The congestion choice applies to a start when its request was granted. Two
tiles serve the four lanes. The requests of cycle t+8 are arbitrated in cycle
t+9, and each granted request reads the from-leaf row of its destination leaf
in that cycle. The requests of one cycle are taken in a rotating lane order
that starts at pointer R: the first request gets tile 0, the second tile 1
and the rest none. A request without a tile is counted in TILE_OVF. After a
cycle with at least one grant, R moves to the lane after the last granted
one. R is 0 after reset.

Tile 1 gives way to the from-leaf scrub (section 8.4) on a bank that both
tiles have read for too long. For each bank b (leaf bits 2:0) a run count
N[b] holds the number of cycles in a row, up to the current one, in which
both tiles read a row of bank b. Bank b is *reserved* in cycle c when N[b]
reached K = 5 in cycle c-1. In a reserved cycle the second request of the
rotating order does not get tile 1 when its leaf lies in bank b. It gets no
tile, takes the hash path when it starts, and is counted in TILE_OVF and in
TILE_RSV. The later requests of that cycle get no tile either, and R moves
as above, past the lane that got tile 0. Because tile 1 cannot read bank b
in a reserved cycle, N[b] is 0 after it, and no bank is read by both tiles
in more than K cycles in a row. N is 0 after reset. The rule depends on the
grants alone, so whether a request is refused does not depend on arrivals,
the scrub or the table contents.

8.2 Tile choice
---------------

For a granted descriptor with destination leaf D, group g and standing set V
(section 6.3) the tile forms, for every uplink m in V, v[m] = max(local[m],
remote[D][m]). The tied set M holds the uplinks of V with the smallest v.
When V is empty the tile finds nothing. V is the live vector L in a settled
lane. On an unsettled lane it leaves out members that came back up since the
lane last settled, so that every path a descriptor takes is one that a later
hit keeps while it stays up.

Each tile keeps a tie pointer P[g] of 6 bits and a run count C[g] of 4 bits
for every group g. Both are 0 after reset, and a flush, a commit or a
disable of g leaves them. The tile
chooses u, the first uplink of M at or after P[g], counting upward and
wrapping from 63 to 0. When M holds two or more uplinks the state of g then
changes, with the weight w[u] of the descriptor's weight vector (section
6.5), as follows:

* C' = C[g] + 1 when u = P[g], and C' = 1 otherwise;
* when C' >= w[u], P[g] becomes (u + 1) mod 64 and C[g] becomes 0;
* otherwise P[g] becomes u and C[g] becomes C'.

A choice with a single uplink in M, and a descriptor whose V is empty, leave
P[g] and C[g] as they are. A descriptor of an uncommitted group still
requests a tile (section 8.1), but its V is formed from members that are not
defined, so P[g] and C[g] are free after its choice. Each tile makes its
choices in the order of its grants, and each choice sees the state left by
every earlier grant of the same tile, a grant in the cycle before included.
The two tiles keep separate state. A choice changes the state even when the
decision of its descriptor does not use the tile result (section 8.1).

While the tied set of a group stays the same, each of its uplinks is chosen
w[u] times in a row before the pointer moves on, so over whole turns of the
pointer every tied uplink takes exactly its weight's share of the group's tie
choices in that tile, whatever other groups do. With every weight 1 the tied
uplinks are taken in turn. The shares are approximate while the tied set
changes, for example between destination leaves of one group.

8.3 Local estimators
--------------------

Each uplink p has a 24-bit byte count X[p] that saturates at its maximum. In
cycle c the estimator of port r = c mod 64 (counted from cycle 0) decays. With
the DRE_CFG shift value s of cycle c:

* X[p](c+1) = X[p](c) - d[p] + a[p](c), saturated, where d[r] = X[r](c) >> s
  and d[p] = 0 for the other ports, and a[p](c) is the sum of tx_bytes of the
  transmit events for p in cycle c-1. Events in one cycle may name the same
  uplink and are all added;
* the metric of port r is loaded in cycle c with the number of thresholds
  DRE_THR0 to DRE_THR6 (values of cycle c) that are less than or equal to
  (X[r](c) - d[r]) << k, where k is 0, 1, 2 or 3 for a SPEED code of 800G,
  400G, 200G or 100G. It holds that value from cycle c+1.

The metrics of the other ports hold. All counts and metrics are zero after
reset.

8.4 From-leaf table
-------------------

The from-leaf table holds, for each destination leaf and uplink, the remote
metric reported by that leaf, a 4-bit age stamp and parity. Leaf bits [2:0]
select one of 8 banks, leaf bits [9:3] the row and uplink bits [5:3] the
column macro. Each tile reads its own copy of the table and every update
writes both copies.

The remote metric of an entry decays as it ages. An age tick occurs in cycle c when
bit 10 of the integer nanosecond count differs between A(c) and A(c+1), and
the epoch it advances is seen from cycle c+1. Ticks are counted while
AGE_PERIOD is not 0. A tick that brings the count to AGE_PERIOD (of the tick's
cycle) or beyond advances the 4-bit epoch and restarts the count, so a period
lowered below the running count advances the epoch on the next tick. While
AGE_PERIOD is 0 the count and the epoch hold. Only reset clears them. An entry written with metric m in epoch e reads in epoch E
with d = (E - e) mod 16 as m when d <= 1 and as max(0, m - (d - 1))
otherwise, so a fresh value holds for at least one full age period. A scrub
engine rewrites entries old enough to read as zero before the stamp can wrap,
without changing what any read returns. It reads a bank through the port of
a copy that no tile reads in that cycle, and writes in cycles that the
queues leave free, which include every scrub cycle (below). A scrub pass starts at every epoch advance
and visits every row of every bank. A pass that sees a fourth advance before
it finishes is counted in SCRUB_OVR, so two passes in a row span at most
seven periods. The scrub skips an entry with a parity error.

An entry with a parity error reads as 0 and is counted in CTB_PERR, once per
row read that finds one.

Each column macro has a queue of up to four waiting writes, shared by both
copies. In every cycle except a scrub cycle a queue first writes its oldest
entry to the macros, and then takes that cycle's new writes in lane order. A
cycle c is a scrub cycle when c mod 8 is 7, counting from cycle 0. In a scrub
cycle no from-leaf queue writes, and the write ports are left to the scrub, so
that a column that receives a write in every cycle is still scrubbed. A new write to an entry
that is still waiting replaces the waiting value in place. Any other write is
added when fewer than four wait, and is otherwise dropped, counted in
CTB_DROP and raises its interrupt. A drop is an event of the cycle in which
the write would have entered the queue (section 9.2). A write made to the
macro in cycle c is seen by row reads in cycle c+1 and later.

Each bank is scrubbed one row at a time. A row is read in the first cycle
after the previous row is done in which a port of the bank is free, at the
earliest one cycle after the previous row's last rewrite, and its rewrites go
out at the latest in the first scrub cycle at least two cycles after the read.
When the previous row's last rewrite took scrub cycle s, a read held back by
at most five cycles is made by cycle s+6 and its rewrites still take scrub
cycle s+8. The tile reservation of section 8.1 (K = 5) holds a read back by at
most five cycles, so the n-th row of a bank is done at the latest 8n cycles
after the first scrub cycle of the pass, and a pass takes at most 1,040 cycles
under any tile and arrival load. A reservation with K = 6 would let a read
miss scrub cycle s+8. The cost to the tiles is at most one refused tile 1
grant in six cycles, and only while both tiles read one bank in every cycle.
SCRUB_OVR stays zero whenever three age periods (3 x AGE_PERIOD x 1.024 us)
are longer than 1,040 clock periods. A period of one tick would hold this
only for clock periods below 2.95 ns, so the smallest period in force is two
ticks (6.144 us for three periods). A write whose AGE_PERIOD field is 1
after the PSTRB merge stores 2, which reads back and is the period in
force. With that, SCRUB_OVR stays zero at every AGE_PERIOD value for
every clock period up to 5.9 ns, which includes the block's 320 MHz clock. The pass time is asserted in every
simulation of the table, ``make test-ctb_saturate`` holds two columns of one
bank at saturation for 100 epochs, and ``make test-ctb_read_starve`` holds
both tiles on one bank.

An init starting in cycle F clears the table. Reads up to cycle F+8 see the
old contents. Writes waiting in a queue at the start of cycle F+8 and writes
that would enter a queue in cycles F+8 to F+135 are discarded, and every entry
reads as metric 0 from cycle F+136 until written again.

8.5 Fabric shim
---------------

The shim (version 2) carries the fields in the table below. Spines raise the
path congestion to the maximum of their queue marks on the path. The payload
kind says what the 9-bit payload holds.

=======  ================  ===================================================
Bits     Field             Meaning
=======  ================  ===================================================
5:0      path tag          uplink of the source leaf that carried the packet
8:6      path congestion   largest congestion mark on the path
10:9     payload kind      0 none, 1 feedback pair, 2 stamp, 3 skew report
19:11    payload           pair: [16:11] feedback tag (uplink of the receiving
                           leaf that the pair is for), [19:17] feedback
                           metric; stamp: the sender's stamp (section 12.1);
                           skew report: the skew measured by the sender
                           (section 12.3)
29:20    source leaf       leaf that sent the packet
31:30    version           2
=======  ================  ===================================================

An arrival in cycle a with another version is dropped and counted in SHIM_BAD.
A good arrival of kind feedback pair writes from-leaf[source leaf][feedback tag]
with the feedback metric and the epoch of cycle a+1, entering the queue in
cycle a+1. It is therefore seen at the earliest by a row read in cycle a+3.
Every good arrival is counted in ARRIVALS.

8.6 To-leaf table
-----------------

The to-leaf table holds, for each source leaf and path tag, the path
congestion that the last arrival from that leaf on that path carried, a change
bit and parity, and for each source leaf a 6-bit pick pointer. It uses the
bank, row and column layout of the from-leaf table with the path tag in place
of the uplink, and one more macro per bank holds the pointers. An entry is 8
bits, laid out as in the table below. The pointer has no parity, because a
wrong pointer only changes the order of later picks.

=====  ==========  ====================================================
Bits   Field       Meaning
=====  ==========  ====================================================
2:0    metric      path congestion of the last arrival
3      change      set by an arrival, cleared by the pick that reports it
6:4    zero
7      parity      even parity over bits 7:0
=====  ==========  ====================================================

A good arrival in cycle a writes to-leaf[source leaf][path tag] with its path
congestion and the change bit set, entering the queue of its column macro in
cycle a+1. The queues follow the rules of the from-leaf queues in section 8.4,
except that they have no scrub cycles. A full queue drops the write, counts it
in TL_DROP and raises its interrupt.

Picks write the table directly. In a cycle in which a pick clear (section 8.7)
writes a column macro, the queue of that macro does not write, and its oldest
entry waits for the next cycle. A write made to a macro in cycle c is seen by
pick reads in cycle c+1 and later.

An init starting in cycle F clears the table and the pointers in the same
cycles as the from-leaf table. Writes waiting in a queue at the start of cycle
F+8, writes that would enter a queue in cycles F+8 to F+135, and pick clears
and pointer writes in those cycles are discarded. From cycle F+136 every entry
reads as metric 0 with the change bit clear, and every pointer as 0, until
written again. After reset the rows and pointer words hold power-up contents
until the clear of the init that starts in cycle 0, so no pick read before
cycle 136 is valid.

8.7 Pick port
-------------

A pick request names a destination leaf and the uplink that will carry the
feedback. The pick reads the to-leaf row of that leaf and returns one entry:
the first changed entry at or after the leaf's pointer, whose change bit it
then clears, or, when no entry has changed, the entry at the pointer as a
refresh. The pointer moves past the returned entry in both cases.

Acceptance. A request on lane i is accepted in cycle a when ``pick_valid`` and
``pick_ready`` of that lane are high. The lanes are ranked each cycle in the
order R, R+1, R+2, R+3 (modulo 4), where R is 0 in cycle 0 and advances by one
every cycle. ``pick_ready`` of lane i is high, while the block is out of reset,
unless the first lane ranked before i that has a valid request for a leaf of
the same bank (leaf bits [2:0]) names a different leaf. It does not depend on
``pick_valid`` of lane i. All accepted requests of one bank in one cycle
therefore name one leaf. In the builds without congestion ``pick_ready`` is
high whenever the block is out of reset.

Read. The row of an accepted request is read in cycle a+1. The read sees the
pointer word (pointer, response count and skew result, section 12.3) and
every entry as written to the macros up to cycle a, with these changes for
the requests of the same leaf accepted in cycles a-3 to a-1 whose reads were
valid:

* the pointer and the response count are the ones left by the latest of
  those requests;
* the skew report reads as not pending when one of them carried it;
* an entry that one of them returned as changed reads as unchanged, whether
  or not its clear was later cancelled.

An entry with a parity error reads as unchanged. A read in cycles F+8 to F+135
of an init, and every read before cycle 136 after reset, is not valid
(section 8.6). A read that is not valid counts no parity error.

Choice. The requests that carry a stamp or a skew report are set aside first
(section 12.3). The other accepted requests of one leaf in one cycle take
entries in lane order, from lane 0 up. A position Q starts at the pointer. Each request takes
the first entry at or after Q, cyclically over the 64 tags, that reads as
changed and that no earlier request of the cycle took, and is then a changed
pick. When there is none it takes the entry at Q and is a refresh pick. Q then
moves to the taken tag plus 1, modulo 64, and the pointer of the leaf becomes
the last Q.

Clear and pointer write. In cycle a+4 each changed pick writes its entry with
the metric that it read and the change bit clear, and the pointer word of each
leaf that was read is written (section 12.3). A clear is cancelled when an arrival for that entry
was written to the macro in cycles a+1 to a+3, or still waits in the queue at
the start of cycle a+4. So a pick never clears a change that it did not report,
and every arrival not seen by its read leaves the change bit set. A request
whose read was not valid writes nothing.

Response. The response of a request accepted in cycle a is valid in cycle a+6
on the same lane. It carries the fields in the table below. LEAF_ID and the
local metric are taken as they stand in cycle a+5.

=======  ================  ===================================================
Bits     Field             Value
=======  ================  ===================================================
5:0      path tag          the request's uplink
8:6      path congestion   the local metric of that uplink (section 8.3)
10:9     payload kind      section 12.3; for a request that takes an entry,
                           1 (pair) when the read was valid and the taken
                           entry had no parity error, and 0 (none) otherwise
19:11    payload           section 12.3; for a pair, [16:11] the taken tag
                           and [19:17] the metric read for it; 0 for kind
                           none
29:20    source leaf       LEAF_ID
31:30    version           2
=======  ================  ===================================================

Every response is counted in PICKS. A response of kind pair is counted in
PICK_CHANGED or PICK_REFRESH by its pick. A taken entry with a parity error
is counted in TL_PERR and raises its interrupt. Its pointer still moves. In
the builds without congestion every response has kind none and payload 0,
and the counters of this section and of section 12 read as zero.

9 Registers
===========

9.1 Access
----------

A write completes with no wait state and a read waits one cycle, with two
exceptions. A WIN_DATA read or write waits three cycles for the shadow table,
and longer only while the shadow is cleared after reset (section 10). A
SKEW_INFO read waits two cycles. PSLVERR and the busy checks of a refused
command are taken in the setup cycle of the transfer. The read data of any
register other than WIN_DATA is taken in the cycle after the setup cycle, so a
read returns the register as it stood in that cycle. The block holds the
address and write data from the setup cycle, because the APB inputs arrive
late and the read select reaches every register. Writes honour PSTRB on
read-write registers and on the write-one-to-clear bits of IRQ_STATUS. Command
registers act on PWDATA as written. Range checks apply to the field after the
PSTRB merge, and bits outside a field are ignored. An unaligned address is
unmapped. A refused FLUSH also drops a CLEAR_CNT in the same write. PSLVERR is
raised, and nothing changes, for an unmapped address, a write to a read-only
register, a refused command and a value out of range. A read of an unmapped
address returns 0, and a read of CMD or COMMIT returns 0 without PSLVERR.
While the block is in reset PREADY is low. In a build without congestion,
CTRL.CONG_EN, DRE_CFG, DRE_THR0..6, SPEED0..3 and AGE_PERIOD, CTRL.SKEW_EN,
CTRL.ADAPT_EN and the read-write registers from 0x200 to 0x25C read as zero
and ignore writes without error, and SKEW_INFO reads as zero.

The registers are listed in the table below. Offsets are byte addresses.

=======  ================  ====  ==========  ==================================
Offset   Name              Type  Reset       Fields
=======  ================  ====  ==========  ==================================
0x000    ID                RO    0x41534C01  identification
0x004    BUILD             RO    build       [0] ASL_CONG, [1] ASL_FLOWLET
0x008    CTRL              RW    0           [0] CONG_EN, [1] SKEW_EN,
                                             [2] ADAPT_EN
0x00C    CMD               WO    0           [0] FLUSH, [1] CLEAR_CNT
0x010    STATUS            RO    -           [0] INIT_BUSY, [1] COMMIT_BUSY,
                                             [2] WINDOW
0x014    LEAF_ID           RW    0           [9:0] this leaf
0x018    SEED0             RW    0           staged H0 seed
0x01C    SEED1             RW    0           staged H1 seed
0x020    CLK_PERIOD        RW    0x032000    [23:0] ns, 16 fraction bits,
                                             not 0
0x024    QUANTUM           RW    6           [3:0] staged q, 6 to 12
0x028    GAP               RW    16          [11:0] quanta, 1 to 3072
0x02C    ADMIN_LO          RW    0           admin-down uplinks 31:0
0x030    ADMIN_HI          RW    0           admin-down uplinks 63:32
0x034    DRE_CFG           RW    4           [3:0] decay shift
0x038    DRE_THR0..6       RW    (i+1) x     [27:0] thresholds, 4 bytes
                                 0x9C40      apart up to 0x050
0x054    SPEED0..3         RW    0           2 bits an uplink, uplink p at
                                             register p/16, bits 2(p%16)+1:2(p%16);
                                             0 800G, 1 400G, 2 200G, 3 100G
0x064    AGE_PERIOD        RW    100         [15:0] ticks of 1.024 us, 0 off,
                                             a write of 1 is taken as 2
0x068    WIN_ADDR          RW    0           [15:8] group, [5:0] slot quad
0x06C    WIN_DATA          RW    -           slot 4q+i in bits [8i+5:8i]
0x070    COMMIT            WO    0           [7:0] group, [9:8] op,
                                             1 commit, 2 disable, 0 and 3
                                             give PSLVERR and change nothing
0x074    COMMIT_STAT       RO    0           [0] busy, [15:8] last accepted group
0x078    VERSION           RO    0x00010002  [31:16] major, [15:0] minor
                                             release
0x080    GROUP_VALID0..7   RO    0           group g at register g/32,
                                             bit g%32, up to 0x09C
0x0A0    IRQ_STATUS        W1C   0           interrupt bits (section 9.3)
0x0A4    IRQ_ENABLE        RW    0           interrupt bits
0x0C0    WEIGHT0..7        RW    0x11111111  4 bits an uplink, uplink p at
                                             register p/8, bits
                                             4(p%8)+3:4(p%8); 1 to 15, a
                                             field of 0 is stored as 1; up
                                             to 0x0DC
0x100    counters          RO    0           section 9.2
0x200    STAMP_SHIFT       RW    0           [2:0] s, stamp unit 2^(q+s) ns
0x204    STAMP_EVERY       RW    8           [4:0] 2, 4, 8 or 16 responses
                                             a stamp
0x208    SKEW_WINDOW       RW    64          [15:0] ticks of 1.024 us, 1 to
                                             65535
0x20C    SKEW_CLASSES      RW    2           [3:0] path classes a window
                                             needs, 1 to 8
0x210    SKEW_AGE          RW    3           [2:0] windows a report stays
                                             fresh, 1 to 7
0x214    GAP_MIN           RW    16          [11:0] quanta, 1 to 3072
0x218    GAP_MARGIN        RW    8           [11:0] quanta, 0 to 3072
0x21C    SKEW_LEAF         RW    0           [9:0] leaf read by SKEW_INFO
0x220    SKEW_INFO         RO    -           [7:0] report R, [10:8] age
                                             counter, [23:12] gap G of the
                                             leaf SKEW_LEAF (section 12)
0x240    PATH_CLASS0..7    RW    0x76543210  4 bits a path tag, tag p at
                                             register p/8, bits
                                             4(p%8)+2:4(p%8) the class, bit
                                             4(p%8)+3 reads 0; up to 0x25C
=======  ================  ====  ==========  ==================================

SKEW_INFO returns the report, age counter and gap of the leaf named by
SKEW_LEAF as they stand in the cycle after the setup cycle, with G formed by
the rule of section 12.6 for a descriptor whose values were all taken in that
cycle. The report field reads 0 while the age counter is 0, because the gap
tables are not cleared and hold no defined value after reset. A field of a
configuration register outside its range gives PSLVERR. A write to STAMP_SHIFT
that changes its value clears the report freshness (section 12.5).

A WIN_DATA read returns four shadow slots of the addressed group and quad,
with bits 7:6 of each byte zero. A write stores the slots whose PSTRB bit is
set. Each completed WIN_DATA access advances the quad by one, wrapping within
the group.

9.2 Counters
------------

Counters are 32 bits, saturate at their maximum and are cleared by
CMD.CLEAR_CNT. A clear whose access phase ends in cycle W removes every
event with an event cycle up to W, except that CTB_DROP and TL_DROP still
count their events of cycles W-1 and W. An event is
seen by reads whose setup cycle is at least three cycles after its event
cycle, which take their data at least four cycles after it.

The counters and their event cycles are listed in the table below. An event
cycle is counted from the cycle t of the descriptor, or a of the arrival or
of the accepted pick request, or is given in the section whose number is
shown.

=======  ==============  ==========  =========================================
Offset   Name            Event       Counts
=======  ==============  ==========  =========================================
0x100    DECISIONS0..3   t+16        decisions of lane 0 to 3, 4 bytes apart
0x110    BYTES0..3       t+16        desc_len of the decisions of lane 0 to 3
0x120    STARTS          t+16        tracked decisions of committed groups,
                                     class start
0x124    HITS            t+16        tracked decisions of committed groups,
                                     class hit
0x128    COLLISIONS      t+16        tracked decisions of committed groups,
                                     class collision
0x12C    INHERITED       t+16        starts that install the hash path
0x130    TILE_OVF        t+16        tile requests without a tile
0x134    NOPATH          t+16        no-path decisions
0x138    FLT_PERR        t+5         flowlet entries read with a parity error
0x13C    WB_DROP         5.10        flowlet writes dropped at a full write
                                     buffer
0x140    SWEEP_OVR       5.8         sweep passes over their time
0x144    COMMITS         6.2         completed commits and disables
0x148    CONG            t+16        congestion decisions
0x14C    REMAPS          t+16        remap decisions
0x150    CTB_PERR        t+11        row reads with a parity error
0x154    CTB_DROP        a+1         from-leaf writes dropped at a full queue
0x158    SHIM_BAD        a+1         arrivals with a bad version
0x15C    SCRUB_OVR       c+2         scrub passes that see a fourth epoch
                                     advance, made by the age tick of cycle
                                     c (section 8.4)
0x160    ROW_READS       t+9         from-leaf row reads, one per granted
                                     tile request
0x164    FLT_WRITES      5.8         flowlet bank writes of drains, the
                                     sweeper and the init clear
0x168    TILE_USE        t+9         granted tile requests, one tile-enable
                                     each
0x16C    ARRIVALS        a+1         good arrivals
0x170    PICKS           a+6         pick responses
0x174    PICK_CHANGED    a+6         responses with feedback valid, changed
                                     picks
0x178    PICK_REFRESH    a+6         responses with feedback valid, refresh
                                     picks
0x17C    TL_PERR         a+6         picks whose taken entry had a parity
                                     error
0x180    TL_DROP         a+1         to-leaf writes dropped at a full queue
0x184    COMMIT_WAIT     6.2         cycles of a busy commit with a replica
                                     write held back by a lane read
0x188    TILE_RSV        t+9         tile requests refused tile 1 on a
                                     reserved bank (section 8.1)
0x18C    SKEW_SAMPLES    12.4        stamps measured
0x190    SKEW_SKIP       12.4        stamps not measured while SKEW_EN is set
0x194    SKEW_RESULTS    12.4        skew results presented to a result slot
0x198    SKEW_LOST       12.4        results replaced in a slot by another
                                     leaf's
0x19C    STAMPS_SENT     a+6         responses of kind stamp
0x1A0    REPORTS_SENT    a+6         responses of kind skew report
0x1A4    REPORTS_RECV    a+1         good arrivals of kind skew report
0x1A8    GAP_DROP        12.5        skew reports dropped at a full report
                                     queue
0x1AC    SKEW_PERR       12.3, 12.4  results and window entries read with a
                                     parity error
=======  ==============  ==========  =========================================

9.3 Interrupts
--------------

Each interrupt bit is set by its event and cleared by a write of 1 to it. The
bit of an event with event cycle e is held in IRQ_STATUS from the cycle given
in the table below. A write whose access phase ends in cycle W clears the bit
from cycle W+1. When a set and a clear of one bit take effect from the same
cycle, the set wins and the bit stays set. ``irq`` is high in cycle c+1 when,
in cycle c, a bit set in IRQ_STATUS is also set in IRQ_ENABLE.

The interrupt bits are listed in the table below. The event cycle of a bit is
that of the counter of the same name in section 9.2, that of COMMITS for
COMMIT_DONE, and F+2048 for INIT_DONE, the first cycle with INIT_BUSY clear
after an init that starts in cycle F (section 5.5).

===  ============  =========================================  =========
Bit  Name          Event                                      Held from
===  ============  =========================================  =========
0    WB_DROP       a flowlet write dropped                    e+1
1    SWEEP_OVR     a sweep pass over its time                 e+1
2    FLT_PERR      a flowlet parity error                     e+1
3    CTB_PERR      a from-leaf parity error                   e+1
4    CTB_DROP      a from-leaf write dropped                  e+3
5    SHIM_BAD      an arrival with a bad version              e+1
6    INIT_DONE     an init finished                           e+1
7    COMMIT_DONE   a commit or disable reached every lane     e+1
8    SCRUB_OVR     a scrub pass over its time                 e+1
9    TL_PERR       a to-leaf parity error on a pick           e+1
10   TL_DROP       a to-leaf write dropped                    e+3
11   GAP_DROP      a skew report dropped                      e+2
12   SKEW_PERR     a window entry or result parity error      e+2
13   SKEW_LOST     a skew result lost in its slot             e+2
===  ============  =========================================  =========

10 Reset
========

``rst_n`` is asserted asynchronously and released through three register
stages. While it is asserted, and in the three cycles after it rises, every
output valid, PREADY, ``pick_ready`` and ``irq`` are low, and no
descriptor, event, arrival, pick request or APB transfer is taken. Cycle 0
is the cycle after the third rising edge of ``clk`` with ``rst_n`` high.
Descriptors in flight when reset is asserted get no decision. All state is
reset; the flowlet and from-leaf tables are cleared by the init that starts in
cycle 0, and the member shadow by a clear that holds WIN_DATA accesses for
at most 300 cycles. The block has one clock domain, so there is no partial
reset.

11 Requests that meet
=====================

The outcome wherever two requests meet on one entry, register or resource is
given in the table below.

================================  ===========================================
Requests                          Outcome
================================  ===========================================
two descriptors of one lane on    in cycle order (section 5.2)
one flowlet entry
descriptors of different lanes    no shared flowlet state
more than two tile requests in    rotating lane order, rest counted
one cycle                         (section 8.1)
tile 1 and the from-leaf scrub    tile 1 is refused after K cycles in a row
on one bank                       of both tiles on the bank (section 8.1)
commit and a member read          new contents from descriptors in C+1
window write and commit           writes completed before the COMMIT
                                  write are included
commit while busy                 refused with PSLVERR
flush while init busy             refused with PSLVERR
flush and descriptors in flight   section 5.5
sweeper and a lane write          the lane wins, the sweep write is cancelled
two arrivals to one from-leaf     the higher lane's value remains
entry in one cycle
two arrivals to one to-leaf       the higher lane's value remains
entry in one cycle
queue write and scrub cycle       the queue waits (section 8.4)
pick requests of one cycle to     accepted in rank order, one leaf a bank
leaves of one bank                (section 8.7)
pick requests of one cycle to     successive entries in lane order
one leaf
picks of one leaf in successive   pointer and reported changes forwarded
cycles                            (section 8.7)
arrival and a pick on one         the pick's clear is cancelled unless the
to-leaf entry                     arrival was written before the pick's read
pick clear and a to-leaf queue    the clear writes, the queue waits
write on one macro
arrival and a row read            seen when written before the read's cycle
transmit events to one uplink     all added in the same cycle
interrupt set and W1C clear       the set wins
counter increment and clear       the clear wins
ADMIN_DOWN write and snapshot     the value in cycle t+7
WEIGHT write and a descriptor     the value in cycle t+7 (section 6.5)
report write and a descriptor     seen when written before cycle t+1
                                  (section 12.6)
GAP and an adaptive gap           G = GAP when GAP is below it
skew result and a pick of its     the pick's pending clear is cancelled
leaf                              (section 12.3)
skew result and a pointer write   the pointer write first, the result waits
of another leaf                   in its bank's slot (section 12.4)
two skew reports for one leaf     the later value is written
in the queue
STAMP_SHIFT write and reports     freshness cleared, queue emptied
                                  (section 12.5)
seed or quantum write             used from the next init
gap write                         used by descriptors from the next cycle
================================  ===========================================

12 Adaptive gap
===============

12.1 Operation
--------------

A flowlet may move to another path only after an idle time longer than the
spread of one-way delay between the paths it can take, or its packets arrive
out of order at the destination leaf. Each leaf therefore measures, for every
source leaf, the spread of delay over the paths from that leaf, reports it
back to the source in the shim, and uses the last report from each
destination leaf to set the gap G of its descriptors (section 12.6). The
function is part of the full build only and is enabled by CTRL.SKEW_EN
(stamps, reports and measurement) and CTRL.ADAPT_EN (use of reports).

Delays are measured with stamps. The stamp of cycle c is

  st(c) = (floor(A(c) / 2^16) >> (q + s)) mod 512

where A(c) is the timebase of section 5.6, q the active quantum of cycle c
and s the STAMP_SHIFT value of cycle c, so a stamp counts units of
U = 2^(q+s) ns. In the builds without congestion s is 0. Each decision
carries the stamp of its descriptor's cycle on ``dec_stamp``, which the
switch keeps with the packet, and a pick request carries on ``pick_stamp``
the stamp of the packet that will take the response. A stamp response
(section 12.3) returns ``pick_stamp`` to the destination leaf, which
subtracts it from its own stamp of the arrival cycle. The clocks of two
leaves are not aligned, but the offset is the same for every path between
them, so the spread of these differences over paths is the delay skew.

Configuration rule. Every leaf of the fabric must program the same quantum,
STAMP_SHIFT and PATH_CLASS values. STAMP_SHIFT must keep the largest
expected skew below 256 U, because a larger spread aliases and a stored
result saturates at 255. To change any of them, software clears
CTRL.ADAPT_EN on every leaf, changes the values, and sets ADAPT_EN again
SKEW_AGE + 2 windows after the last leaf has changed. A write that changes
STAMP_SHIFT, and every init, clear the report freshness of section 12.5, and
window state and results measured with another STAMP_SHIFT are not used, so
no stored value is read in the wrong unit.

12.2 Shim kinds
---------------

An arrival of kind stamp or skew report (section 8.5) writes the to-leaf
table as every good arrival does. A stamp is measured (section 12.4) and a
skew report enters the report queue (section 12.5). A stamp is ignored while
CTRL.SKEW_EN is clear in cycle a+1. A skew report payload above 255 is taken
as 255. Good report arrivals are counted in REPORTS_RECV.

12.3 Payload choice
-------------------

Each destination leaf D has, beside its pick pointer, a 4-bit response count
K[D], a measured skew result R[D] with the STAMP_SHIFT value it was measured
with and a parity bit, and a pending bit. All are 0 after an init.

The accepted requests of one leaf in one cycle a, whose read is valid, are
numbered j = 0, 1, ... in lane order. Request j has the count
k_j = (K + j) mod 16, where K is the count read in cycle a+1 with the
forwarding of section 8.7 (the count left by the latest request of D
accepted in cycles a-3 to a-1 whose read was valid). K[D] becomes
(K + n) mod 16 for n such requests, whatever CTRL.SKEW_EN. With the values of
STAMP_EVERY and CTRL.SKEW_EN of cycle a+2:

* request j carries a stamp when SKEW_EN is set and k_j mod STAMP_EVERY
  is 0;
* otherwise, the first request of D in lane order that does not carry a
  stamp carries the skew report of D when SKEW_EN is set and the report is
  pending;
* every other request takes a to-leaf entry as in section 8.7 and carries a
  feedback pair.

The report of D is pending when the pending bit read in cycle a+1 is set,
the stored STAMP_SHIFT equals STAMP_SHIFT of cycle a+2, the result has even
parity, and no request of D accepted in cycles a-3 to a-1 with a valid read
carried the report. A result with a parity error is not reported, and each
group of requests of one leaf in one cycle that reads it with the pending bit
set counts one in SKEW_PERR, with the event cycle a+6 (section 9.2).

A request that carries a stamp or a report takes no to-leaf entry. The
requests that carry pairs take entries among themselves, in lane order, by
the choice rule of section 8.7, and the pointer moves only past the entries
they take. A request whose read is not valid writes nothing and its response
has kind none.

In cycle a+4 the group's pointer word is written with the new pointer and
count. When the group carried the report, the pending bit is cleared in the
same write, unless a result of D was written to the macro in cycles a+1 to
a+4 (section 12.4), so a pick never clears a report newer than its read.

The response fields are given in the table below. Every response is counted
in PICKS, a stamp in STAMPS_SENT, a report in REPORTS_SENT, and a pair by its
kind as in section 8.7.

=========  ================  ===================================================
Kind       Payload [19:11]   Value
=========  ================  ===================================================
0 none     0                 read not valid, a taken entry with a parity error,
                             or a build without congestion
1 pair     [16:11] tag,      as in section 8.7
           [19:17] metric
2 stamp    ``pick_stamp``    the request's stamp
3 report   R[D]              the measured skew, bit 19 zero
=========  ================  ===================================================

12.4 Measurement
----------------

Sample. A stamp arrival in cycle a from source leaf S on path tag p gives the
sample x = (st(a) - stamp) mod 512. At most one stamp is measured a cycle.
The stamp arrivals of cycle a are taken in cycle m = a+1 in the lane order
Q, Q+1, Q+2, Q+3 (modulo 4): the first is measured and Q becomes its lane
plus 1, and the others are counted in SKEW_SKIP. Q is 0 after reset. In
cycles F+1 to F+135 of an init that starts in cycle F no stamp is measured,
every one is counted in SKEW_SKIP and Q holds. Measured stamps are counted
in SKEW_SAMPLES. The event cycle of both counts is m.

Windows. A window tick count advances at every age tick of section 8.4,
whatever AGE_PERIOD. A tick in cycle c that brings the count to SKEW_WINDOW
(value of cycle c) or beyond restarts it at 0 and advances the 15-bit window
number N, seen from cycle c+1. Cycle c is then a window boundary. Both are 0
after reset and only reset clears them.

Window entry. Each source leaf S has an entry of the fields in the table
below, 0 after an init. The entry is *usable* when valid is set, the parity
is even and the stored shift equals STAMP_SHIFT of cycle m.

=======  =========  ===========================================================
Bits     Field      Meaning
=======  =========  ===========================================================
0        valid      the entry holds a window
3:1      shift      STAMP_SHIFT of the samples
18:4     window     window number N of the samples
27:19    base       first sample of the window
36:28    lo         least offset (x - base) mod 512 seen, as a signed 9-bit
                    value
45:37    hi         greatest such offset
53:46    classes    bit k set when a sample of path class k was seen
62:54    zero
63       parity     even parity over bits 63:0
=======  =========  ===========================================================

The path class of tag p is field p of PATH_CLASS, and the offset of a sample
is d = (x - base) mod 512 read as a signed value from -256 to 255. A sample
measured in cycle m, with window number N and class k of cycle m, updates the
entry of S as follows:

* when the entry is not usable, the sample opens a window: valid 1, shift s,
  window N, base x, lo = hi = 0, classes = 1 << k;
* when it is usable and its window is N, lo becomes min(lo, d), hi becomes
  max(hi, d), and bit k of classes is set;
* when it is usable and its window is another, the window is finished and the
  sample opens a new one as above. When the finished window is N - 1
  (mod 2^15) and its classes hold at least SKEW_CLASSES (value of cycle m)
  set bits, the result r = min(255, hi - lo) is stored for S with the entry's
  shift. Otherwise nothing is stored, because a window that saw one path or
  one sample would report a spread near zero, and an older one is out of
  date. The window number wraps, so a leaf with no stamp measured for 32,768
  windows (2.1 s at the reset value of SKEW_WINDOW) has its old window
  finished as N - 1 and reported, and a leaf silent for 32,767 windows adds
  the sample to its old window.

Samples of one leaf are applied in the order of their cycles, each to the
entry as left by the one before. An entry read with a parity error is not
usable, and is counted in SKEW_PERR with the event cycle m+1 and raises its
interrupt. A sample reads the stored entry unless a sample of the same leaf
was measured in cycle m-1 or m-2, whose state it then takes in place of the
stored one, so a parity error is found only by a sample that reads the
entry.

Result store. Results are stored beside the pick pointers in the to-leaf
pointer macro of the leaf's bank (leaf bits 2:0), which has one write port.
A result of a sample measured in cycle m is presented in cycle m+2 and counted
in SKEW_RESULTS with that event cycle. Each bank has one result slot. In
every cycle c the write port of bank b serves, in this order, the init clear,
the pointer write of the picks of cycle c-4 (section 8.7), and the slot:

* when the slot holds a result of leaf D at the start of cycle c and the
  pointer write of cycle c is for leaf D, the result is written with it;
* when the slot holds a result at the start of cycle c and there is no
  pointer write in bank b in cycle c and no clear, the result is written;
* otherwise the result waits in the slot.

A written result sets R[D], its shift and parity and the pending bit, and
the slot is empty from the next cycle. A result presented in cycle p is
loaded into its bank's slot at the end of cycle p. A result still in the
slot and not written in cycle p is then replaced, and when its leaf differs
it is counted in SKEW_LOST with the event cycle p+1 and raises its
interrupt. Results held in a slot at the start of cycle F+8 of an init are
discarded.

12.5 Report queue and freshness
-------------------------------

A good skew report arrival in cycle a from leaf D enters the report queue in
cycle a+1. In every cycle the queue first writes its oldest report and then
takes the cycle's new reports in lane order. A report for a leaf that already
waits replaces the waiting value in place. Any other report is added when
fewer than four wait and is otherwise dropped, counted in GAP_DROP with the
event cycle a+1, and raises its interrupt.

A report written in cycle w sets the table entry of D to its value and the
age counter of D to SKEW_AGE (value of cycle w), both seen from cycle w+1.
At every window boundary (section 12.4) each age counter that is not 0, and
not set in the same cycle, steps down by one. The report of D is *fresh*
while its age counter is not 0, that is until the SKEW_AGE-th window boundary
after the write.

An init that starts in cycle F and a write that changes STAMP_SHIFT in cycle
W clear every age counter and empty the queue at the end of that cycle, and
the queue neither writes nor takes a report in it. No report is fresh from
cycle F+1 or W+1 until a new one is written.

12.6 Gap of a descriptor
------------------------

The gap G of a descriptor with destination leaf D in cycle t is

* GAP, when ADAPT_EN is clear or the report of D is not fresh;
* otherwise min(GAP, max(GAP_MIN, min(4095, R * 2^s) + GAP_MARGIN)),

in quanta, where GAP is the value of cycle t, and ADAPT_EN, the freshness
and report value R of D, s = STAMP_SHIFT, GAP_MIN and GAP_MARGIN are the
values of cycle t+1. The shifted report saturates before the margin is added,
so a large skew cannot wrap to a small gap. G never exceeds GAP, so the
rules that must cover the gap of every flow use GAP: the clear age of
section 5.8, which is at least GAP, the post-init window of section 5.7
and the drop marks of section 5.11. In the builds without congestion G is
GAP.

G enters the classification of section 5.3 only for the descriptor's own
flow: a matching tag is judged against G, and another flow's entry against
GAP, so an entry is never evicted inside its owner's gap by a descriptor
with a shorter one.

12.7 Errors
-----------

The errors of the function and their effects are listed in the table below.

=============================  =============================================
Error                          Effect
=============================  =============================================
window entry parity error      entry not usable, the sample opens a new
                               window, SKEW_PERR
result parity error            no report of that result, SKEW_PERR
result replaced in its slot    the result is lost, SKEW_LOST
report queue full              the report is lost, GAP_DROP; the gap of D
                               is updated by the next report
shim with another version      dropped, SHIM_BAD
=============================  =============================================

A lost result or report only delays an update. A lost update can leave a
stale but fresh report in use for at most SKEW_AGE windows, and G never
exceeds GAP.
