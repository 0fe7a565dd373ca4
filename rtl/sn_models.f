rtl/macro_models/fakeram7_2048x39.sv
rtl/macro_models/fakeram7_256x256.sv
rtl/macro_models/fakeram7_256x32.sv
rtl/macro_models/fakeram7_64x256.sv
