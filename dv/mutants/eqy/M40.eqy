# M40 of the mutant table on mnf_ms_dec

# Only ports and flop outputs keep their names, so eqy cuts the design at the
# flops and not at every internal wire. That keeps the partitions to a few
# hundred instead of several thousand, each a yosys call.
[gold]
read_slang -f gold.f --top mnf_ms_dec
prep -top mnf_ms_dec
memory_map
flatten
opt_clean
rename -hide w:* i:* %d o:* %d t:*dff* %x:+[Q] t:*dff* %d %d

[gate]
read_slang -f gate.f --top mnf_ms_dec
prep -top mnf_ms_dec
memory_map
flatten
opt_clean
rename -hide w:* i:* %d o:* %d t:*dff* %x:+[Q] t:*dff* %d %d

[strategy sat]
use sat
depth 5
