rtl/bnt_pkg.sv
rtl/bnt_fifo.sv
rtl/bnt_rr_arb.sv
rtl/bnt_ord_chain.sv
rtl/bnt_ord_rlx.sv
rtl/bnt_ord_cq.sv
rtl/bnt_ord.sv
formal/bnt_ord_props.sv
formal/bnt_ord_bind.sv
dv/unit/ord/tb_ord.sv
dv/unit/ord_props/tb_ord_props.sv
