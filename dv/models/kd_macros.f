dv/models/kd_fakeram_model.sv
dv/models/kd_fakeregfile_model.sv
dv/models/fakeram_32x46.sv
dv/models/fakeram7_128x64.sv
dv/models/fakeram7_256x32.sv
dv/models/fakeram_256x64.sv
dv/models/fakeregfile_32x46.sv
dv/models/fakeregfile_64x64.sv
dv/models/fakeregfile_128x64.sv
