+define+SGOF_MACROS
rtl/common/sgof_ram_sp.sv
rtl/common/sgof_ram_1r1w.sv
dv/gate/models/fakeram7_128x64.sv
dv/gate/models/fakeram7_2048x39.sv
dv/gate/models/fakeram7_256x256.sv
dv/gate/models/fakeram7_256x32.sv
dv/gate/models/fakeram7_256x34.sv
dv/gate/models/fakeram7_64x21.sv
dv/gate/models/fakeram_256x128.sv
dv/gate/models/fakeram_256x64.sv
dv/gate/models/fakeram_32x46.sv
dv/gate/models/fakeram_512x8.sv
dv/gate/models/fakeram_64x20.sv
dv/gate/models/fakeram_64x22.sv
dv/gate/models/fakeregfile_128x64.sv
dv/gate/models/fakeregfile_32x46.sv
dv/gate/models/fakeregfile_64x64.sv
dv/gate/models/sgof_gate_rf_model.sv
dv/gate/models/sgof_gate_sp_model.sv
dv/gate/sgof_ram_tiling_tb.sv
