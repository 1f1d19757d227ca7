# M28 of the mutant table on mnf_enc_acc

# Only ports and flop outputs keep their names, so eqy cuts the design at the
# flops and not at every internal wire. That keeps the partitions to a few
# hundred instead of several thousand, each a yosys call.
[gold]
read_slang -f gold.f --top mnf_enc_acc
prep -top mnf_enc_acc
memory_map
flatten
opt_clean
rename -hide w:* i:* %d o:* %d t:*dff* %x:+[Q] t:*dff* %d %d

[gate]
# The extra loop pass selects past the end of a vector, an error in slang by
# default. As a warning the write is dropped, as in Verilator and synthesis.
read_slang -f gate.f --top mnf_enc_acc -Wno-error=range-oob
prep -top mnf_enc_acc
memory_map
flatten
opt_clean
rename -hide w:* i:* %d o:* %d t:*dff* %x:+[Q] t:*dff* %d %d

# Most partitions are small and sat proves them at once. A wide one can take
# sat many minutes, so after five minutes it goes to abc, whose structural
# hashing merges the identical gold and gate logic.
[strategy sat]
use sat
depth 5
timeout 300

[strategy abc]
use sby
depth 5
engine abc pdr
