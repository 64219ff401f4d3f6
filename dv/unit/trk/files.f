rtl/bnt_pkg.sv
rtl/bnt_rr_arb.sv
rtl/bnt_trk_cam.sv
rtl/bnt_trk_pool.sv
rtl/bnt_trk.sv
dv/unit/trk/tb_trk.sv
