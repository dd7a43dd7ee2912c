dv/macro/km_fakeram_model.sv
dv/macro/km_fakeregfile_model.sv
dv/macro/fakeram7_64x21.sv
dv/macro/fakeram7_64x25.sv
dv/macro/fakeram7_64x28.sv
dv/macro/fakeram7_64x256.sv
dv/macro/fakeram7_128x64.sv
dv/macro/fakeram7_256x32.sv
dv/macro/fakeram7_256x34.sv
dv/macro/fakeram7_256x256.sv
dv/macro/fakeram7_2048x39.sv
dv/macro/fakeram_32x46.sv
dv/macro/fakeram_64x20.sv
dv/macro/fakeram_64x22.sv
dv/macro/fakeram_256x64.sv
dv/macro/fakeram_256x128.sv
dv/macro/fakeram_512x8.sv
dv/macro/fakeregfile_32x46.sv
dv/macro/fakeregfile_64x64.sv
dv/macro/fakeregfile_128x64.sv
