rtl/sequencer/spw_seq_pkg.sv
rtl/sequencer/spw_scoreboard.sv
rtl/sequencer/spw_seq_report_count.sv
rtl/sequencer/spw_seq_pick.sv
rtl/sequencer/spw_seq_heads.sv
rtl/sequencer/spw_seq_vec_stream.sv
rtl/sequencer/spw_seq_mem_read.sv
rtl/sequencer/spw_seq_mem_stream.sv
rtl/sequencer/spw_seq_xlane_stream.sv
rtl/sequencer/spw_sequencer.sv
