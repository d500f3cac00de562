rtl/common/sim/fakeram7_256x256.sv
rtl/common/sim/fakeram7_64x256.sv
