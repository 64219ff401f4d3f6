-f rtl/feed/bnt_feed.f
rtl/sim/fakeram7_256x256.sv
rtl/sim/fakeregfile_128x64.sv
