+define+SYNTHESIS
-f rtl/zci.f
dv/macros/fakeram7_2048x39.sv
dv/macros/fakeregfile_128x64.sv
dv/macros/fakeregfile_64x64.sv
