tmx_macro_1rw.sv
tmx_macro_1r1w.sv
fakeram7_64x256.sv
fakeram7_128x64.sv
fakeregfile_128x64.sv
fakeregfile_64x64.sv
ICGx1_ASAP7_75t_R.sv
