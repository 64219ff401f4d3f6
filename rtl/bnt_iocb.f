rtl/bnt_pkg.sv
rtl/bnt_fifo.sv
rtl/bnt_rr_arb.sv
rtl/bnt_axi_split.sv
rtl/bnt_chain_map.sv
rtl/bnt_axi_btab.sv
rtl/bnt_axi_wpath.sv
rtl/bnt_axi_rpath.sv
rtl/bnt_axi_in.sv
rtl/bnt_trk_cam.sv
rtl/bnt_trk_pool.sv
rtl/bnt_trk.sv
rtl/bnt_req.sv
rtl/bnt_ord_chain.sv
rtl/bnt_ord_rlx.sv
rtl/bnt_ord_cq.sv
rtl/bnt_ord.sv
rtl/bnt_snp.sv
rtl/bnt_ram_1r1w.sv
rtl/bnt_buf.sv
rtl/bnt_rd.sv
rtl/bnt_csr.sv
rtl/bnt_iocb.sv
