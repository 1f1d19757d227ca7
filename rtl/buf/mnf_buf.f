+incdir+rtl/include
rtl/common/mnf_fifo.v
rtl/common/mnf_skid.v
rtl/common/mnf_rr_arb.v
rtl/common/mnf_ram_sp.v
rtl/buf/mnf_buf_xbar.v
rtl/buf/mnf_buf_gearbox.v
rtl/buf/mnf_buf_nand.v
rtl/buf/mnf_buf_alloc.v
rtl/buf/mnf_buf_lkp.v
rtl/buf/mnf_buf_axi_rd.v
rtl/buf/mnf_buf_axi_wr.v
rtl/buf/mnf_buf_stager.v
rtl/buf/mnf_buf_dmo.v
rtl/buf/mnf_buf_reset.v
rtl/buf/mnf_buf_bank.v
rtl/buf/mnf_buf_host.v
rtl/buf/mnf_buf.v
