rtl/bnt_pkg.sv
rtl/bnt_fifo.sv
rtl/bnt_rr_arb.sv
rtl/bnt_axi_split.sv
rtl/bnt_chain_map.sv
rtl/bnt_axi_btab.sv
rtl/bnt_axi_wpath.sv
rtl/bnt_axi_rpath.sv
rtl/bnt_axi_in.sv
dv/unit/axi_split/tb_axi_split.sv
