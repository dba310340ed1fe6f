rtl/lib/asl_ram_sp.v
rtl/lib/asl_ram_rf.v
rtl/lib/asl_cg.v
rtl/lib/asl_rst_sync.v
rtl/lib/asl_rst_pipe.v
rtl/lib/asl_onehot_mux.v
-f rtl/units/asl_hash.f
-f rtl/units/asl_lane.f
-f rtl/units/asl_flt.f
-f rtl/units/asl_age.f
-f rtl/units/asl_chg.f
-f rtl/units/asl_dre.f
-f rtl/units/asl_sel.f
-f rtl/units/asl_ctb.f
-f rtl/units/asl_fbrx.f
-f rtl/units/asl_fbtx.f
-f rtl/units/asl_skew.f
-f rtl/units/asl_gap.f
-f rtl/units/asl_csr.f
rtl/asl_top.v
