# Reduced-size elaboration of the decoders and the encoder, 32-bit circulants
read_slang -f rtl/bf/mnf_bf.f syn/macro_stubs.v --top mnf_bf -G CIRC=32
hierarchy -check -top mnf_bf
proc
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
flatten
opt_clean
check -assert
tee -o build/elab/reduced_mnf_bf.txt stat
design -reset

read_slang -f rtl/enc/mnf_enc.f syn/macro_stubs.v --top mnf_enc -G CIRC=32
hierarchy -check -top mnf_enc
proc
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
flatten
opt_clean
check -assert
tee -o build/elab/reduced_mnf_enc.txt stat
design -reset

read_slang -f rtl/ms/mnf_ms.f syn/macro_stubs.v --top mnf_ms -G LANES=32
hierarchy -check -top mnf_ms
proc
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
flatten
opt_clean
check -assert
tee -o build/elab/reduced_mnf_ms.txt stat
