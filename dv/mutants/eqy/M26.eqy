[gold]
read_slang -I include --top gfl_regs gold/gfl_regs.v
prep -top gfl_regs

[gate]
read_slang -I include --top gfl_regs gate/gfl_regs.v
prep -top gfl_regs

[strategy sat]
use sat
depth 5
