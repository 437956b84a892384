rtl/common/hw_ram_1p.v
rtl/common/hw_ram_1r1w.v
pnr/gate/hw_gate_sram.v
pnr/gate/hw_gate_regfile.v
pnr/gate/fakeram7_2048x39.v
pnr/gate/fakeram7_256x256.v
pnr/gate/fakeram7_64x256.v
pnr/gate/fakeregfile_128x64.v
pnr/gate/fakeregfile_64x64.v
pnr/gate/fakeregfile_32x46.v
