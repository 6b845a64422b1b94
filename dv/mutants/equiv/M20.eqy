# The default of highest_row is read only when a later row is non-empty
[gold]
read_verilog -sv -I@RTL@ @GOLD@
prep -top bw_bmp_walker

[gate]
read_verilog -sv -I@RTL@ @GATE@
prep -top bw_bmp_walker

[match *]
gold-nomatch later_pick
gate-nomatch later_pick

[strategy sat]
use sat
depth 5
