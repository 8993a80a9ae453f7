-f rtl/rbl.f
rtl/models/fakeram7_2048x39.sv
rtl/models/fakeram7_128x64.sv
