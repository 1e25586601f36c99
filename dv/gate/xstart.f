rtl/common/amr_pkg.sv
rtl/common/amr_ram_pkg.sv
-f rtl/common/macros.f
dv/gate/tb_xstart.sv
