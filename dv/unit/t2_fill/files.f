rtl/pkg/hd_pkg.sv
rtl/lib/hd_ram_2p.sv
rtl/packet/hd_t2_fill.sv
dv/unit/t2_fill/tb_t2_fill.sv
