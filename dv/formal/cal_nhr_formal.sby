[tasks]
nhr_drain cut
nhr_bound cut
nhr_prot cut
nhr_atomic cut
nhr_reach

# Full proofs by k-induction: nhr_drain, nhr_bound and nhr_prot. Bounded check: nhr_atomic, every
# step from reset up to the depth, which reaches the first flip and reads on both sides of its
# boundary. The reach task covers those and runs by hand, because it takes far longer.
[options]
nhr_drain: mode prove
nhr_drain: depth 2
nhr_bound: mode prove
nhr_bound: depth 2
nhr_prot: mode prove
nhr_prot: depth 2
nhr_atomic: mode bmc
nhr_atomic: depth 28
nhr_reach: mode cover
nhr_reach: depth 28
timeout 600

[engines]
nhr_drain: smtbmc yices
nhr_bound: smtbmc yices
nhr_prot: smtbmc yices
nhr_atomic: abc bmc3
nhr_reach: smtbmc bitwuzla

# The model is cut to the cone of the properties and assumptions at bit level, which leaves out the
# tables and queue fields that no property reads. The cover task keeps the memories as arrays.
[script]
nhr_drain: read_slang -f dv/formal/cal_nhr_formal.f --top cal_nhr_formal_top -G CHECK_ATOMIC=0 -G CHECK_BOUND=0 -G CHECK_PROT=0
nhr_bound: read_slang -f dv/formal/cal_nhr_formal.f --top cal_nhr_formal_top -G CHECK_ATOMIC=0 -G CHECK_DRAIN=0 -G CHECK_PROT=0
nhr_prot: read_slang --unroll-limit=100000 -f dv/formal/cal_nhr_formal.f --top cal_nhr_formal_top -G CHECK_ATOMIC=0 -G CHECK_DRAIN=0 -G CHECK_BOUND=0
nhr_atomic: read_slang -f dv/formal/cal_nhr_formal.f --top cal_nhr_formal_top -G CHECK_DRAIN=0 -G CHECK_BOUND=0 -G CHECK_PROT=0
nhr_reach: read_slang -f dv/formal/cal_nhr_formal.f --top cal_nhr_formal_top -G CHECK_DRAIN=0 -G CHECK_BOUND=0 -G CHECK_PROT=0
prep -top cal_nhr_formal_top
flatten
cut: memory_map
opt -fast
cut: simplemap
cut: opt_clean
cut: select -set cone t:$check %ci*
cut: delete t:* @cone %d
cut: opt_clean -purge

[files]
rtl rtl
dv/models dv/models
dv/formal dv/formal
