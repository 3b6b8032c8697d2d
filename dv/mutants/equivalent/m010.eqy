# Mutant m010 against the result stage, small build

[gold]
read_slang -F {gold}/rtl/apl_macros.f
blackbox fakeram7_*
read_slang --allow-toplevel-iface-ports -F {gold}/rtl/apl_small.f --top apl_result_stage

[gate]
read_slang -F {gate}/rtl/apl_macros.f
blackbox fakeram7_*
read_slang --allow-toplevel-iface-ports -F {gate}/rtl/apl_small.f --top apl_result_stage

# Flatten and map the flop arrays, so that the output FIFO's register file becomes one flop per word
[script]
prep -top apl_result_stage
flatten
opt
memory_map
opt

# Keep names on ports and flop outputs only, so that the partitions form around state
rename -hide w:* t:*dff* %co:+[Q] w:* %i x:* %u %d

# These carry different values in slots that the output FIFO never takes. Left unmatched, they are
# proved through the FIFO entries, the table macros' pins and the ports that they drive.
[match apl_result_stage]
gold-nomatch u_next_hop_read.*
gold-nomatch u_merge.*
gold-nomatch result_valid

[strategy sby]
use sby
depth 6
engine smtbmc yices
