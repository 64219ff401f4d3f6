rtl/bnt_pkg.sv
rtl/bnt_fifo.sv
rtl/bnt_snp.sv
formal/bnt_snp_props.sv
formal/bnt_snp_bind.sv
dv/unit/snp/tb_snp.sv
dv/unit/snp_props/tb_snp_props.sv
