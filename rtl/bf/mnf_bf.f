+incdir+rtl/include
rtl/common/mnf_ram_sp.v
rtl/common/mnf_fifo.v
rtl/common/mnf_crc32.v
rtl/common/mnf_const_table.v
rtl/bf/mnf_bf_rot.v
rtl/bf/mnf_bf_table.v
rtl/bf/mnf_bf_popcount.v
rtl/bf/mnf_bf_mem.v
rtl/bf/mnf_bf_load.v
rtl/bf/mnf_bf_dec.v
rtl/bf/mnf_bf_wb.v
rtl/bf/mnf_bf.v
