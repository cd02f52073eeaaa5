rtl/common/spw_reset_sync.sv
rtl/common/spw_fifo.sv
