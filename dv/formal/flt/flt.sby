# ============================================================================
# flt.sby : flowlet store forwarding rule, k-induction at 16 entries
# ============================================================================
# Result: unbounded. Every task is a k-induction proof at depth 1 (smtbmc
# with bitwuzla), with a basecase from reset over the same depth. Run all
# tasks; the proof holds only when every one reports PASS.
#
# Checked, at ROWS = 2 (8 banks x 2 rows = 16 entries) and WB_DEPTH = 16:
#   prop    flt_entry_s8 and the lane views of s7, s14 and s15 (the store
#           entry, or the lane write register under flt_match_sK) equal a
#           reference memory updated in descriptor order at the s16
#           broadcast; the s7 and s14 views also carry the write of that
#           cycle, as the s8 and s15 stages load them. flt_dep_s8 is set
#           exactly when an older tracked descriptor with the same index
#           entered 1 to 8 cycles before. An entry whose valid bit the
#           sweeper cleared is accepted only while it is stale, older than
#           the sweeper's clear age, the larger of GAP and 2047.
#           The class of section 5.3, with a free gap G of each descriptor
#           up to GAP, its own timestamp T and tag and free member, live
#           and status vectors, is the same on each of those four views as
#           on the reference entry: a matching tag judged against G (fresh
#           when a <= G), another tag against GAP (held when a <= GAP),
#           and the early class of the tile request. So a sweep write
#           never changes a class for any G up to GAP.
#   inv_*   strengthening invariants in the order t a c w d m s l g; each
#           task assumes all groups in the previous cycle and the earlier
#           groups in the current cycle, and prop assumes them all:
#           t old entries stay stale, a stage and s16 registers and the
#           match flags track the descriptors, whose T and G stay in
#           range, c the s4 source, w one buffer slot per entry holding the
#           latest write, with the pin count of each held slot equal to
#           17 - s for the youngest tracked lookup of its index at stage s
#           (s4 to s16) and zero without one, d drains and buffer lookups
#           return the reference,
#           m bank words and buffered s4 data, s the entry state of every
#           descriptor in flight (one task per entry), l the s4 entry, g
#           bank read data, the sweep engines and the sweeper's registered
#           timestamp.
# The write buffer path (s16 register, buffer, drain to the bank, later read
# from the bank or from the buffer) and the sweeper lie inside the proof for
# any number of cycles. The sweeper's cancel has no term for a slot that
# holds the index (section 5.8), so a sweep write may land while a slot
# holds a newer entry, which then drains over it.
#
# Assumptions (environment):
#   - no init clear (age_clr_en low): the clear, the discarded writes after
#     F and the buffer flush are not proved;
#   - no write-buffer drop (flt_events WB_DROP low) and no replacement of
#     an expired slot (no held slot is filled by a push). At 16 entries a
#     full buffer holds every index (one slot per entry, group w), so a
#     push always merges and neither can occur. Drop handling, WB_DROP
#     accounting, the expiry flags and the replacement by a hit's write
#     (section 5.10) are therefore not exercised or proved here. Only the
#     pin counts behind the expiry rule are proved (group w), under fills
#     of free slots, merges and lookups. The hit flag of the lane write
#     (lane_wr_hit_s16) is free;
#   - the drop marks, the run vectors and run times, the cover flag and the
#     mark, run and run age outputs of each lookup are not checked. They
#     are free in the induction step, and the sweeper does not read them
#     (section 5.8);
#   - the lane writes only for a tracked descriptor at s15, with timestamp
#     equal to age_now_q;
#   - age_now_q moves by 0 or 1 per cycle and csr_gap is constant, 1 to
#     2030. The harness judges staleness at the current timestamp, which a
#     descriptor in flight may trail by up to 16 quanta. An entry stale at
#     the current timestamp is then at least 2048 - 16 = 2032 quanta old
#     for every descriptor in flight, and the class checks need that to
#     exceed the held limit GAP, which holds up to GAP 2031. The proved
#     range stops at 2030, one quantum inside that. GAP 2031 to 3072,
#     which includes every gap whose clear age is GAP rather than 2047
#     (GAP 2048 and up), is not proved here; there the sweeper ages an
#     entry from the timestamp of its read cycle, which no later reader
#     of the cleared entry trails (section 5.8);
#   - at s3 a descriptor's G is at most csr_gap and its T lags age_now_q
#     by 0 to 3 quanta (cycle t is three cycles before s3);
#   - no valid reference entry reaches age 4095, so no timestamp wraps.
#     The sweep period of section 5.8 that makes this hold in the design is
#     not proved, and a gap change is not covered.
# Only ROWS = 2 is proved, not the 2048-row banks. The lane write register
# is modelled in the harness as a flop loaded from the free s15 write ports,
# and the views as the lane forms them. The class rule is applied in the
# harness to those views. The lane's own class logic (its two windows and
# compares) is outside this proof and is proved by dv/formal/lane_gap
# against the views that this proof gives.

[tasks]
prop
inv_t
inv_a
inv_c
inv_w
inv_d
inv_m
inv_s0
inv_s1
inv_s2
inv_s3
inv_s4
inv_s5
inv_s6
inv_s7
inv_s8
inv_s9
inv_s10
inv_s11
inv_s12
inv_s13
inv_s14
inv_s15
inv_l
inv_g

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
prop: read_slang -D FLT_CHECK=1 -I . asl_ram_sp.v asl_flt_first.v asl_flt_wbuf.v asl_flt_sweep.v asl_flt_mark.v asl_flt.v asl_flt_formal.sv --top asl_flt_formal
inv_t: read_slang -D FLT_CHECK=2 -I . asl_ram_sp.v asl_flt_first.v asl_flt_wbuf.v asl_flt_sweep.v asl_flt_mark.v asl_flt.v asl_flt_formal.sv --top asl_flt_formal
inv_a: read_slang -D FLT_CHECK=4 -I . asl_ram_sp.v asl_flt_first.v asl_flt_wbuf.v asl_flt_sweep.v asl_flt_mark.v asl_flt.v asl_flt_formal.sv --top asl_flt_formal
inv_c: read_slang -D FLT_CHECK=8 -I . asl_ram_sp.v asl_flt_first.v asl_flt_wbuf.v asl_flt_sweep.v asl_flt_mark.v asl_flt.v asl_flt_formal.sv --top asl_flt_formal
inv_w: read_slang -D FLT_CHECK=16 -I . asl_ram_sp.v asl_flt_first.v asl_flt_wbuf.v asl_flt_sweep.v asl_flt_mark.v asl_flt.v asl_flt_formal.sv --top asl_flt_formal
inv_d: read_slang -D FLT_CHECK=32 -I . asl_ram_sp.v asl_flt_first.v asl_flt_wbuf.v asl_flt_sweep.v asl_flt_mark.v asl_flt.v asl_flt_formal.sv --top asl_flt_formal
inv_m: read_slang -D FLT_CHECK=64 -I . asl_ram_sp.v asl_flt_first.v asl_flt_wbuf.v asl_flt_sweep.v asl_flt_mark.v asl_flt.v asl_flt_formal.sv --top asl_flt_formal
inv_s0: read_slang -D FLT_CHECK=128 -D FLT_SEL=0 -I . asl_ram_sp.v asl_flt_first.v asl_flt_wbuf.v asl_flt_sweep.v asl_flt_mark.v asl_flt.v asl_flt_formal.sv --top asl_flt_formal
inv_s1: read_slang -D FLT_CHECK=128 -D FLT_SEL=1 -I . asl_ram_sp.v asl_flt_first.v asl_flt_wbuf.v asl_flt_sweep.v asl_flt_mark.v asl_flt.v asl_flt_formal.sv --top asl_flt_formal
inv_s2: read_slang -D FLT_CHECK=128 -D FLT_SEL=2 -I . asl_ram_sp.v asl_flt_first.v asl_flt_wbuf.v asl_flt_sweep.v asl_flt_mark.v asl_flt.v asl_flt_formal.sv --top asl_flt_formal
inv_s3: read_slang -D FLT_CHECK=128 -D FLT_SEL=3 -I . asl_ram_sp.v asl_flt_first.v asl_flt_wbuf.v asl_flt_sweep.v asl_flt_mark.v asl_flt.v asl_flt_formal.sv --top asl_flt_formal
inv_s4: read_slang -D FLT_CHECK=128 -D FLT_SEL=4 -I . asl_ram_sp.v asl_flt_first.v asl_flt_wbuf.v asl_flt_sweep.v asl_flt_mark.v asl_flt.v asl_flt_formal.sv --top asl_flt_formal
inv_s5: read_slang -D FLT_CHECK=128 -D FLT_SEL=5 -I . asl_ram_sp.v asl_flt_first.v asl_flt_wbuf.v asl_flt_sweep.v asl_flt_mark.v asl_flt.v asl_flt_formal.sv --top asl_flt_formal
inv_s6: read_slang -D FLT_CHECK=128 -D FLT_SEL=6 -I . asl_ram_sp.v asl_flt_first.v asl_flt_wbuf.v asl_flt_sweep.v asl_flt_mark.v asl_flt.v asl_flt_formal.sv --top asl_flt_formal
inv_s7: read_slang -D FLT_CHECK=128 -D FLT_SEL=7 -I . asl_ram_sp.v asl_flt_first.v asl_flt_wbuf.v asl_flt_sweep.v asl_flt_mark.v asl_flt.v asl_flt_formal.sv --top asl_flt_formal
inv_s8: read_slang -D FLT_CHECK=128 -D FLT_SEL=8 -I . asl_ram_sp.v asl_flt_first.v asl_flt_wbuf.v asl_flt_sweep.v asl_flt_mark.v asl_flt.v asl_flt_formal.sv --top asl_flt_formal
inv_s9: read_slang -D FLT_CHECK=128 -D FLT_SEL=9 -I . asl_ram_sp.v asl_flt_first.v asl_flt_wbuf.v asl_flt_sweep.v asl_flt_mark.v asl_flt.v asl_flt_formal.sv --top asl_flt_formal
inv_s10: read_slang -D FLT_CHECK=128 -D FLT_SEL=10 -I . asl_ram_sp.v asl_flt_first.v asl_flt_wbuf.v asl_flt_sweep.v asl_flt_mark.v asl_flt.v asl_flt_formal.sv --top asl_flt_formal
inv_s11: read_slang -D FLT_CHECK=128 -D FLT_SEL=11 -I . asl_ram_sp.v asl_flt_first.v asl_flt_wbuf.v asl_flt_sweep.v asl_flt_mark.v asl_flt.v asl_flt_formal.sv --top asl_flt_formal
inv_s12: read_slang -D FLT_CHECK=128 -D FLT_SEL=12 -I . asl_ram_sp.v asl_flt_first.v asl_flt_wbuf.v asl_flt_sweep.v asl_flt_mark.v asl_flt.v asl_flt_formal.sv --top asl_flt_formal
inv_s13: read_slang -D FLT_CHECK=128 -D FLT_SEL=13 -I . asl_ram_sp.v asl_flt_first.v asl_flt_wbuf.v asl_flt_sweep.v asl_flt_mark.v asl_flt.v asl_flt_formal.sv --top asl_flt_formal
inv_s14: read_slang -D FLT_CHECK=128 -D FLT_SEL=14 -I . asl_ram_sp.v asl_flt_first.v asl_flt_wbuf.v asl_flt_sweep.v asl_flt_mark.v asl_flt.v asl_flt_formal.sv --top asl_flt_formal
inv_s15: read_slang -D FLT_CHECK=128 -D FLT_SEL=15 -I . asl_ram_sp.v asl_flt_first.v asl_flt_wbuf.v asl_flt_sweep.v asl_flt_mark.v asl_flt.v asl_flt_formal.sv --top asl_flt_formal
inv_l: read_slang -D FLT_CHECK=256 -I . asl_ram_sp.v asl_flt_first.v asl_flt_wbuf.v asl_flt_sweep.v asl_flt_mark.v asl_flt.v asl_flt_formal.sv --top asl_flt_formal
inv_g: read_slang -D FLT_CHECK=512 -I . asl_ram_sp.v asl_flt_first.v asl_flt_wbuf.v asl_flt_sweep.v asl_flt_mark.v asl_flt.v asl_flt_formal.sv --top asl_flt_formal
prep -top asl_flt_formal
memory_map
opt -fast

[files]
rtl/include/asl_defs.vh
rtl/lib/asl_ram_sp.v
rtl/units/asl_flt_first.v
rtl/units/asl_flt_wbuf.v
rtl/units/asl_flt_sweep.v
rtl/units/asl_flt_mark.v
rtl/units/asl_flt.v
dv/formal/flt/asl_flt_formal.sv
