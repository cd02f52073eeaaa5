rtl/common/spw_reset_sync.sv
rtl/common/spw_fifo.sv
rtl/common/spw_stripe.sv
rtl/common/spw_unstripe.sv
