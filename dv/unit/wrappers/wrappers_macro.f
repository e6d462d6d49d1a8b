+define+SYNTHESIS
-f dv/unit/wrappers/wrappers.f
dv/unit/wrappers/macros/fakeregfile_128x64.sv
dv/unit/wrappers/macros/fakeregfile_64x64.sv
dv/unit/wrappers/macros/fakeregfile_32x46.sv
dv/unit/wrappers/macros/fakeram7_2048x39.sv
dv/unit/wrappers/macros/fakeram7_256x32.sv
dv/unit/wrappers/macros/fakeram7_256x256.sv
dv/unit/wrappers/macros/fakeram7_64x256.sv
