+incdir+rtl/include
rtl/common/mnf_ram_sp.v
rtl/common/mnf_ram_1r1w.v
rtl/common/mnf_fifo.v
rtl/common/mnf_crc32.v
rtl/common/mnf_const_table.v
rtl/ms/mnf_ms_rot.v
rtl/ms/mnf_ms_check.v
rtl/ms/mnf_ms_norm.v
rtl/ms/mnf_ms_update.v
rtl/ms/mnf_ms_layer.v
rtl/ms/mnf_ms_stop.v
rtl/ms/mnf_ms_dec.v
rtl/ms/mnf_ms_wb.v
rtl/ms/mnf_ms.v
