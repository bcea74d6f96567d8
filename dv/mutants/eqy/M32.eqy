[gold]
read_slang -I include --top gfl_spray_ctrl gold/gfl_spray_ctrl.v gold/gfl_crc32.v reset_first_stub.sv reset_first_bind.sv
read_verilog -formal -overwrite reset_first.v
prep -top gfl_spray_ctrl
flatten

[gate]
read_slang -I include --top gfl_spray_ctrl gate/gfl_spray_ctrl.v gate/gfl_crc32.v reset_first_stub.sv reset_first_bind.sv
read_verilog -formal -overwrite reset_first.v
prep -top gfl_spray_ctrl
flatten

[match gfl_spray_ctrl]
gold-nomatch nak_from_q
gate-nomatch nak_from_q
gold-nomatch nak_upper
gate-nomatch nak_upper

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
engine abc pdr
