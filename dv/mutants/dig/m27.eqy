# the row ties off a slot of a level array that no node of the tree reads, so both sides are the
# same logic

[gold]
read_slang -D SYNTHESIS -Igold gold/fc_pkg.sv gold/fc_dig_pkg.sv gold/fc_dig_collect_node.sv gold/fc_dig_collect.sv --top fc_dig_collect -G Channels=8
prep -top fc_dig_collect
memory_map
opt_clean -purge

[gate]
read_slang -D SYNTHESIS -Igate gate/fc_pkg.sv gate/fc_dig_pkg.sv gate/fc_dig_collect_node.sv gate/fc_dig_collect.sv --top fc_dig_collect -G Channels=8
prep -top fc_dig_collect
memory_map
opt_clean -purge

[strategy sat]
use sat
depth 1
