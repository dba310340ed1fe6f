// ============================================================================
// asl_regs_check.sv : register map constants exposed to the header test
// ============================================================================

module asl_regs_check (
    output wire [31:0] regs_value[146]
);

  `include "asl_defs.vh"
  `include "asl_regs.vh"

  // ---------------------------------------------------------------- register map
  // The order must match the table in tb_regs.cpp.
  assign regs_value[0]  = 32'(ASL_APB_ADDR_W);
  assign regs_value[1]  = 32'(ASL_REG_ID);
  assign regs_value[2]  = 32'(ASL_REG_BUILD);
  assign regs_value[3]  = 32'(ASL_REG_CTRL);
  assign regs_value[4]  = 32'(ASL_REG_CMD);
  assign regs_value[5]  = 32'(ASL_REG_STATUS);
  assign regs_value[6]  = 32'(ASL_REG_LEAF_ID);
  assign regs_value[7]  = 32'(ASL_REG_SEED0);
  assign regs_value[8]  = 32'(ASL_REG_SEED1);
  assign regs_value[9]  = 32'(ASL_REG_CLK_PERIOD);
  assign regs_value[10] = 32'(ASL_REG_QUANTUM);
  assign regs_value[11] = 32'(ASL_REG_GAP);
  assign regs_value[12] = 32'(ASL_REG_ADMIN_LO);
  assign regs_value[13] = 32'(ASL_REG_ADMIN_HI);
  assign regs_value[14] = 32'(ASL_REG_DRE_CFG);
  assign regs_value[15] = 32'(ASL_REG_DRE_THR0);
  assign regs_value[16] = 32'(ASL_REG_SPEED0);
  assign regs_value[17] = 32'(ASL_REG_AGE_PERIOD);
  assign regs_value[18] = 32'(ASL_REG_WIN_ADDR);
  assign regs_value[19] = 32'(ASL_REG_WIN_DATA);
  assign regs_value[20] = 32'(ASL_REG_COMMIT);
  assign regs_value[21] = 32'(ASL_REG_COMMIT_STAT);
  assign regs_value[22] = 32'(ASL_REG_VERSION);
  assign regs_value[23] = 32'(ASL_REG_GROUP_VALID0);
  assign regs_value[24] = 32'(ASL_REG_IRQ_STATUS);
  assign regs_value[25] = 32'(ASL_REG_IRQ_ENABLE);

  // ---------------------------------------------------------------- counters
  assign regs_value[26] = 32'(ASL_REG_CNT_DECISIONS0);
  assign regs_value[27] = 32'(ASL_REG_CNT_BYTES0);
  assign regs_value[28] = 32'(ASL_REG_CNT_STARTS);
  assign regs_value[29] = 32'(ASL_REG_CNT_HITS);
  assign regs_value[30] = 32'(ASL_REG_CNT_COLLISIONS);
  assign regs_value[31] = 32'(ASL_REG_CNT_INHERITED);
  assign regs_value[32] = 32'(ASL_REG_CNT_TILE_OVF);
  assign regs_value[33] = 32'(ASL_REG_CNT_NOPATH);
  assign regs_value[34] = 32'(ASL_REG_CNT_FLT_PERR);
  assign regs_value[35] = 32'(ASL_REG_CNT_WB_DROP);
  assign regs_value[36] = 32'(ASL_REG_CNT_SWEEP_OVR);
  assign regs_value[37] = 32'(ASL_REG_CNT_COMMITS);
  assign regs_value[38] = 32'(ASL_REG_CNT_CONG);
  assign regs_value[39] = 32'(ASL_REG_CNT_REMAPS);
  assign regs_value[40] = 32'(ASL_REG_CNT_CTB_PERR);
  assign regs_value[41] = 32'(ASL_REG_CNT_CTB_DROP);
  assign regs_value[42] = 32'(ASL_REG_CNT_SHIM_BAD);
  assign regs_value[43] = 32'(ASL_REG_CNT_SCRUB_OVR);
  assign regs_value[44] = 32'(ASL_REG_CNT_ROW_READS);
  assign regs_value[45] = 32'(ASL_REG_CNT_FLT_WRITES);
  assign regs_value[46] = 32'(ASL_REG_CNT_TILE_USE);
  assign regs_value[47] = 32'(ASL_REG_CNT_ARRIVALS);
  assign regs_value[48] = 32'(ASL_REG_CNT_PICKS);
  assign regs_value[49] = 32'(ASL_REG_CNT_PICK_CHANGED);
  assign regs_value[50] = 32'(ASL_REG_CNT_PICK_REFRESH);
  assign regs_value[51] = 32'(ASL_REG_CNT_TL_PERR);
  assign regs_value[52] = 32'(ASL_REG_CNT_TL_DROP);
  assign regs_value[53] = 32'(ASL_REG_CNT_COMMIT_WAIT);
  assign regs_value[54] = 32'(ASL_REG_CNT_TILE_RSV);
  assign regs_value[55] = 32'(ASL_REG_CNT_LAST);

  // ---------------------------------------------------------------- fields
  assign regs_value[56] = ASL_ID_VALUE;
  assign regs_value[57] = ASL_VERSION_VALUE;
  assign regs_value[58] = 32'(ASL_CTRL_CONG_EN);
  assign regs_value[59] = 32'(ASL_CMD_FLUSH);
  assign regs_value[60] = 32'(ASL_CMD_CLEAR_CNT);
  assign regs_value[61] = 32'(ASL_STATUS_INIT_BUSY);
  assign regs_value[62] = 32'(ASL_STATUS_COMMIT_BUSY);
  assign regs_value[63] = 32'(ASL_STATUS_WINDOW);
  assign regs_value[64] = 32'(ASL_COMMIT_OP_COMMIT);
  assign regs_value[65] = 32'(ASL_COMMIT_OP_DISABLE);

  // ---------------------------------------------------------------- interrupt bits
  assign regs_value[66] = 32'(ASL_IRQ_WB_DROP);
  assign regs_value[67] = 32'(ASL_IRQ_SWEEP_OVR);
  assign regs_value[68] = 32'(ASL_IRQ_FLT_PERR);
  assign regs_value[69] = 32'(ASL_IRQ_CTB_PERR);
  assign regs_value[70] = 32'(ASL_IRQ_CTB_DROP);
  assign regs_value[71] = 32'(ASL_IRQ_SHIM_BAD);
  assign regs_value[72] = 32'(ASL_IRQ_INIT_DONE);
  assign regs_value[73] = 32'(ASL_IRQ_COMMIT_DONE);
  assign regs_value[74] = 32'(ASL_IRQ_SCRUB_OVR);
  assign regs_value[75] = 32'(ASL_IRQ_TL_PERR);
  assign regs_value[76] = 32'(ASL_IRQ_TL_DROP);
  assign regs_value[77] = 32'(ASL_IRQ_W);

  // ---------------------------------------------------------------- shared sizes in the header
  assign regs_value[78] = 32'(ASL_QUANT_MIN);
  assign regs_value[79] = 32'(ASL_QUANT_MAX);
  assign regs_value[80] = 32'(ASL_GAP_MAX);
  assign regs_value[81] = 32'(ASL_PERIOD_FRAC);
  assign regs_value[82] = 32'(ASL_DRE_THRESHOLDS);
  assign regs_value[83] = 32'(ASL_SPEED_W);
  assign regs_value[84] = 32'((64'd1 << ASL_PERIOD_W) - 1);
  assign regs_value[85] = 32'((64'd1 << ASL_TS_W) - 1);
  assign regs_value[86] = 32'((64'd1 << ASL_LEAF_W) - 1);
  assign regs_value[87] = 32'((64'd1 << ASL_DRE_THR_W) - 1);
  assign regs_value[88] = 32'((64'd1 << ASL_AGE_PERIOD_W) - 1);
  assign regs_value[89] = 32'((64'd1 << ASL_QUANT_W) - 1);
  assign regs_value[90] = 32'((64'd1 << ASL_DRE_SHIFT_W) - 1);

  // ---------------------------------------------------------------- uplink weights
  assign regs_value[91] = 32'(ASL_REG_WEIGHT0);
  assign regs_value[92] = ASL_WEIGHT_RESET;
  assign regs_value[93] = 32'(ASL_WEIGHT_W);
  assign regs_value[94] = 32'(ASL_WEIGHT_MAX);
  assign regs_value[95] = 32'(ASL_WEIGHT_REGS);
  assign regs_value[96] = 32'(32 / ASL_WEIGHT_W);
  assign regs_value[97] = 32'((64'd1 << ASL_WEIGHT_W) - 1);
  assign regs_value[98] = 32'(ASL_WEIGHT_VEC_W);

  // ---------------------------------------------------------------- adaptive gap registers
  assign regs_value[99]  = 32'(ASL_REG_STAMP_SHIFT);
  assign regs_value[100] = 32'(ASL_REG_STAMP_EVERY);
  assign regs_value[101] = 32'(ASL_REG_SKEW_WINDOW);
  assign regs_value[102] = 32'(ASL_REG_SKEW_CLASSES);
  assign regs_value[103] = 32'(ASL_REG_SKEW_AGE);
  assign regs_value[104] = 32'(ASL_REG_GAP_MIN);
  assign regs_value[105] = 32'(ASL_REG_GAP_MARGIN);
  assign regs_value[106] = 32'(ASL_REG_SKEW_LEAF);
  assign regs_value[107] = 32'(ASL_REG_SKEW_INFO);
  assign regs_value[108] = 32'(ASL_REG_PATH_CLASS0);

  // ---------------------------------------------------------------- adaptive gap counters
  assign regs_value[109] = 32'(ASL_REG_CNT_SKEW_SAMPLES);
  assign regs_value[110] = 32'(ASL_REG_CNT_SKEW_SKIP);
  assign regs_value[111] = 32'(ASL_REG_CNT_SKEW_RESULTS);
  assign regs_value[112] = 32'(ASL_REG_CNT_SKEW_LOST);
  assign regs_value[113] = 32'(ASL_REG_CNT_STAMPS_SENT);
  assign regs_value[114] = 32'(ASL_REG_CNT_REPORTS_SENT);
  assign regs_value[115] = 32'(ASL_REG_CNT_REPORTS_RECV);
  assign regs_value[116] = 32'(ASL_REG_CNT_GAP_DROP);
  assign regs_value[117] = 32'(ASL_REG_CNT_SKEW_PERR);

  // ---------------------------------------------------------------- adaptive gap fields and reset values
  assign regs_value[118] = 32'(ASL_CTRL_SKEW_EN);
  assign regs_value[119] = 32'(ASL_CTRL_ADAPT_EN);
  assign regs_value[120] = 32'(ASL_STAMP_SHIFT_RESET);
  assign regs_value[121] = 32'(ASL_STAMP_EVERY_RESET);
  assign regs_value[122] = 32'(ASL_SKEW_WINDOW_RESET);
  assign regs_value[123] = 32'(ASL_SKEW_CLASSES_RESET);
  assign regs_value[124] = 32'(ASL_SKEW_AGE_RESET);
  assign regs_value[125] = 32'(ASL_GAP_MIN_RESET);
  assign regs_value[126] = 32'(ASL_GAP_MARGIN_RESET);
  assign regs_value[127] = ASL_PATH_CLASS_RESET;

  // ---------------------------------------------------------------- adaptive gap interrupt bits
  assign regs_value[128] = 32'(ASL_IRQ_GAP_DROP);
  assign regs_value[129] = 32'(ASL_IRQ_SKEW_PERR);
  assign regs_value[130] = 32'(ASL_IRQ_SKEW_LOST);

  // ---------------------------------------------------------------- adaptive gap sizes in the header
  assign regs_value[131] = 32'((64'd1 << ASL_STAMP_SHIFT_W) - 1);
  assign regs_value[132] = 32'((64'd1 << ASL_STAMP_EVERY_W) - 1);
  assign regs_value[133] = 32'((64'd1 << ASL_SKEW_WINDOW_W) - 1);
  assign regs_value[134] = 32'((64'd1 << ASL_SKEW_CLASSES_W) - 1);
  assign regs_value[135] = 32'((64'd1 << ASL_SKEW_AGE_W) - 1);
  assign regs_value[136] = 32'((64'd1 << ASL_TS_W) - 1);
  assign regs_value[137] = 32'((64'd1 << ASL_TS_W) - 1);
  assign regs_value[138] = 32'((64'd1 << ASL_LEAF_W) - 1);
  assign regs_value[139] = 32'(ASL_CLASSES);
  assign regs_value[140] = 32'(ASL_GAP_MAX);
  assign regs_value[141] = 32'((64'd1 << ASL_CLASS_W) - 1);
  assign regs_value[142] = 32'((64'd1 << ASL_SKEW_W) - 1);
  assign regs_value[143] = 32'(ASL_UPLINKS / 8);
  assign regs_value[144] = 32'((64'd1 << ASL_SKEW_AGE_W) - 1);
  assign regs_value[145] = 32'((64'd1 << ASL_TS_W) - 1);

endmodule
