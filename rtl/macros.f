rtl/macros/fakeram7_128x64.sv
