[tasks]
n8_d4_q4
n10_d6_q4
n6_d6_q6

[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
n8_d4_q4: read_slang -G N_W=8 -G D_W=4 -G Q_W=4 --top div_formal mrs_div.sv div_formal.sv
n10_d6_q4: read_slang -G N_W=10 -G D_W=6 -G Q_W=4 --top div_formal mrs_div.sv div_formal.sv
n6_d6_q6: read_slang -G N_W=6 -G D_W=6 -G Q_W=6 --top div_formal mrs_div.sv div_formal.sv
prep -top div_formal

[files]
rtl/common/mrs_div.sv
dv/formal/div/div_formal.sv
