[options]
mode bmc
vcd_sim on
depth 2

[engines]
smtbmc --nopresat bitwuzla

[script]
read_slang -I. -D BW_PROOF -D BW_PROOF_BOOK -G NUM_ORDERS=4 -G ORDER_W=2 -G KEY_BITS=3 -G CODES=3584 --single-unit bw_formal_ost_defs.vh bw_formal_ost_book.sv --top bw_formal_ost_book
prep -top bw_formal_ost_book

[files]
bw_formal_ost_defs.vh
../../rtl/bw_defs.vh
bw_formal_ost_book.sv
