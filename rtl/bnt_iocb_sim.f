rtl/sim/fakeregfile_128x64.sv
-f rtl/bnt_iocb.f
