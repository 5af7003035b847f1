+incdir+rtl/include
rtl/pkg/lh_pkg.sv
rtl/pkg/lh_cos_pkg.sv
rtl/prim/lh_rst_sync.sv
rtl/prim/lh_tmr_copy.sv
rtl/prim/lh_tmr_reg.sv
rtl/prim/lh_fifo.sv
rtl/prim/lh_crc32.sv
rtl/prim/lh_ram_1p_model.sv
rtl/prim/lh_ram_1p.sv
rtl/prim/lh_ram_2p_model.sv
rtl/prim/lh_ram_2p.sv
