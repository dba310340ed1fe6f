rtl/units/asl_ctb_queue.v
rtl/units/asl_ctb_arrival.v
rtl/units/asl_ctb_drop.v
rtl/units/asl_ctb_decode.v
rtl/units/asl_ctb_scrub_bank.v
rtl/units/asl_ctb_scrub.v
rtl/units/asl_ctb_tol.v
rtl/units/asl_ctb.v
