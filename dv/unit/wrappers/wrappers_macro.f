+define+SYNTHESIS
-f dv/unit/wrappers/wrappers.f
dv/unit/wrappers/macros/fakeregfile_64x64.sv
dv/unit/wrappers/macros/fakeregfile_32x46.sv
