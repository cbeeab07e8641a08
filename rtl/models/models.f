rtl/models/fakeram7_256x256.sv
rtl/models/fakeram_256x64.sv
