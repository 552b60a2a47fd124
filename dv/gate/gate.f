+define+BXW_SMALL
../../rtl/common/bxw_pkg.sv
bxw_top_shell.sv
fakeram7_2048x39.sv
fakeregfile_64x64.sv
fakeregfile_128x64.sv
