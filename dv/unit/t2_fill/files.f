rtl/pkg/hd_pkg.sv
rtl/lib/hd_ram_1p.sv
rtl/packet/hd_t2_fill.sv
rtl/chk/hd_t2_fill_chk.sv
rtl/chk/hd_t2_fill_bind.sv
dv/unit/t2_fill/tb_t2_fill.sv
