rtl/bnt_pkg.sv
rtl/bnt_fifo.sv
rtl/bnt_snp.sv
dv/unit/snp/tb_snp.sv
