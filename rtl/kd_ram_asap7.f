// ============================================================================
// kd_ram_asap7.f
// ASAP7 RAM wrappers and macro models
// ============================================================================

rtl/asap7/kd_ram_sp.sv
rtl/asap7/kd_ram_1r1w.sv

// Macro models, left out of synthesis
dv/macros/fakeram7_128x64.sv
dv/macros/fakeram7_2048x39.sv
dv/macros/fakeram7_256x256.sv
dv/macros/fakeram7_256x32.sv
dv/macros/fakeram7_64x256.sv
dv/macros/fakeram_256x128.sv
dv/macros/fakeram_256x64.sv
dv/macros/fakeram_32x46.sv
dv/macros/fakeram_512x8.sv
dv/macros/fakeregfile_128x64.sv
dv/macros/fakeregfile_32x46.sv
dv/macros/fakeregfile_64x64.sv
