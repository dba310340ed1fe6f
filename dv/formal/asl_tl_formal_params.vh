// ============================================================================
// asl_tl_formal_params.vh : to-leaf table size of the pend and pick proofs
// ============================================================================

// ---------------------------------------------------------------- table
// Two leaves (0 and 8) share bank 0, which has two column macros of eight
// entries and one pointer macro, so the table holds 32 entries.
localparam BANKS  = 1;
localparam COLS   = 2;
localparam ROWS   = 2;
localparam TAGS   = COLS * 8;
localparam TAG_W  = 4;
localparam WORD_W = 8 * ASL_TL_W;
