# with 32 bins the clamp and the count less one both give 31, because the limit is five bits wide

[gold]
read_slang --keep-hierarchy -Igold gold/fc_pkg.sv gold/fc_fifo.sv gold/fc_lor_span.sv gold/fc_lor.sv --top fc_lor
hierarchy -top fc_lor
blackbox fc_fifo* fc_lor_span*
hierarchy -top fc_lor
flatten
prep -top fc_lor
memory_map
opt_clean

[gate]
read_slang --keep-hierarchy -Igate gate/fc_pkg.sv gate/fc_fifo.sv gate/fc_lor_span.sv gate/fc_lor.sv --top fc_lor
hierarchy -top fc_lor
blackbox fc_fifo* fc_lor_span*
hierarchy -top fc_lor
flatten
prep -top fc_lor
memory_map
opt_clean

[strategy sat]
use sat
depth 1

[strategy sby]
use sby
depth 2
engine abc pdr
