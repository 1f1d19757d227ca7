# M39 of the mutant table on mnf_ms_dec

# Only ports and flop outputs keep their names, so eqy cuts the design at the
# flops and not at every internal wire. mnf_ms_dec still gives 3,864
# partitions, most of them one lane of a register, each a yosys call.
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

# The whole-register partitions below hold every lane's logic. sat ran past
# its time-out on them without giving up, so they go straight to abc. Every
# other partition skips this strategy (noapply), because a pin alone leaves
# the strategy open to all partitions.
[strategy wide]
use sby
depth 5
engine abc pdr
pin mnf_ms_dec.cur_old_reg
pin mnf_ms_dec.done_index_reg
pin mnf_ms_dec.done_min1_reg
pin mnf_ms_dec.done_min2_reg
pin mnf_ms_dec.done_prod_reg
pin mnf_ms_dec.final_reg
pin mnf_ms_dec.index_reg
pin mnf_ms_dec.iter_reg
pin mnf_ms_dec.layer_ok_reg
pin mnf_ms_dec.min1_reg
pin mnf_ms_dec.min2_reg
pin mnf_ms_dec.next_old_reg
pin mnf_ms_dec.norm_state_reg
pin mnf_ms_dec.prod_reg
pin mnf_ms_dec.rd_column_reg
pin mnf_ms_dec.rd_shift_reg
pin mnf_ms_dec.state_reg
pin mnf_ms_dec.w1_valid_reg
pin mnf_ms_dec.w2_valid_reg
pin mnf_ms_dec.w3_changed_reg
pin mnf_ms_dec.w3_p_reg
pin mnf_ms_dec.w3_valid_reg
pin mnf_ms_dec.wr_active_reg
pin mnf_ms_dec.wr_column_reg
pin mnf_ms_dec.wr_pos_reg
pin mnf_ms_dec.wr_shift_reg
noapply *

[strategy sat]
use sat
depth 5
timeout 300

[strategy abc]
use sby
depth 5
engine abc pdr
