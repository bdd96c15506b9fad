rtl/mem/esn_ram_flops.sv
rtl/mem/esn_ram_tile.sv
rtl/mem/esn_ram_row.sv
rtl/mem/esn_ram_sp.sv
-f rtl/mem/sim/models.f
dv/unit/esn_ram_sp/tb_esn_ram_sp.sv
