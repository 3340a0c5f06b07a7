# every branch of the read case assigns the data, so the value set before the case is never read

[gold]
read_slang --keep-hierarchy -Igold gold/fc_pkg.sv gold/fc_csr_banks.sv gold/fc_csr_counters.sv gold/fc_csr_table.sv gold/fc_csr_switch.sv gold/fc_csr_irq.sv gold/fc_csr.sv --top fc_csr
hierarchy -top fc_csr
blackbox fc_csr_banks* fc_csr_counters* fc_csr_table* fc_csr_switch* fc_csr_irq*
hierarchy -top fc_csr
flatten
prep -top fc_csr
memory_map
opt_clean

[gate]
read_slang --keep-hierarchy -Igate gate/fc_pkg.sv gate/fc_csr_banks.sv gate/fc_csr_counters.sv gate/fc_csr_table.sv gate/fc_csr_switch.sv gate/fc_csr_irq.sv gate/fc_csr.sv --top fc_csr
hierarchy -top fc_csr
blackbox fc_csr_banks* fc_csr_counters* fc_csr_table* fc_csr_switch* fc_csr_irq*
hierarchy -top fc_csr
flatten
prep -top fc_csr
memory_map
opt_clean

[strategy sat]
use sat
depth 1

[strategy sby]
use sby
depth 2
engine abc pdr
