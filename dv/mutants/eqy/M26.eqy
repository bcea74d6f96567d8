[gold]
read_slang -I include --top gfl_regs gold/gfl_regs.v gold/gfl_regs_events.v gold/gfl_regs_counter.v
prep -top gfl_regs

[gate]
read_slang -I include --top gfl_regs gate/gfl_regs.v gate/gfl_regs_events.v gate/gfl_regs_counter.v
prep -top gfl_regs

[strategy sat]
use sat
depth 5
