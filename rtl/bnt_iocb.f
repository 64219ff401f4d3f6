rtl/bnt_pkg.sv
rtl/bnt_axi_in.sv
rtl/bnt_trk.sv
rtl/bnt_req.sv
rtl/bnt_ord.sv
rtl/bnt_snp.sv
rtl/bnt_buf.sv
rtl/bnt_rd.sv
rtl/bnt_csr.sv
rtl/bnt_iocb.sv
