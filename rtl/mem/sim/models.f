rtl/mem/sim/fakeram_32x46.v
rtl/mem/sim/fakeram7_64x256.v
rtl/mem/sim/fakeram_64x20.v
rtl/mem/sim/fakeram7_64x21.v
rtl/mem/sim/fakeram_64x22.v
rtl/mem/sim/fakeram7_64x25.v
rtl/mem/sim/fakeram7_64x28.v
rtl/mem/sim/fakeram7_256x32.v
rtl/mem/sim/fakeram7_256x34.v
rtl/mem/sim/fakeram_256x64.v
rtl/mem/sim/fakeram_256x128.v
rtl/mem/sim/fakeram7_256x256.v
rtl/mem/sim/fakeram_512x8.v
rtl/mem/sim/fakeram7_2048x39.v
