[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D FORMAL spw_pkg.sv spw_scoreboard.sv spw_scoreboard_window.sv spw_scoreboard_formal.sv --top spw_scoreboard_formal
prep -top spw_scoreboard_formal

[files]
rtl/pkg/spw_pkg.sv
rtl/sequencer/spw_scoreboard.sv
dv/formal/spw_scoreboard_window.sv
dv/formal/spw_scoreboard_formal.sv
