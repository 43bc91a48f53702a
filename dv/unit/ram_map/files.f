../../macros/fakeregfile_64x64.sv
../../macros/fakeregfile_128x64.sv
../../macros/fakeram7_256x256.sv
../../../rtl/asap7/gdv_ram_1r1w_tiled.sv
../../../rtl/asap7/gdv_ram_sp_tiled.sv
tb_gdv_ram_map.sv
