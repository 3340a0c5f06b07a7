# the loop only places assertions, which synthesis leaves out, so both sides are the same logic

[gold]
read_slang -D SYNTHESIS -Igold gold/fc_pkg.sv gold/fc_reorder.sv --top fc_reorder
prep -top fc_reorder
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS -Igate gate/fc_pkg.sv gate/fc_reorder.sv --top fc_reorder
prep -top fc_reorder
memory_map
opt_clean

[strategy sat]
use sat
depth 1
