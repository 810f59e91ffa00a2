[tasks]
nhr_drain cone
nhr_bound cone
nhr_prot cone
nhr_atomic cone
nhr_reach

# Every task of CI is a full proof by k-induction. The reach task covers the first flip and reads on
# both sides of its boundary, and runs by hand, because it takes far longer.
[options]
nhr_drain: mode prove
nhr_drain: depth 2
nhr_bound: mode prove
nhr_bound: depth 2
nhr_prot: mode prove
nhr_prot: depth 2
nhr_atomic: mode prove
nhr_atomic: depth 2
nhr_reach: mode cover
nhr_reach: depth 28
timeout 600

[engines]
nhr_drain: smtbmc yices
nhr_bound: smtbmc yices
nhr_prot: smtbmc yices
nhr_atomic: smtbmc bitwuzla
nhr_reach: smtbmc bitwuzla

# The model is cut to the cone of the properties and assumptions, which leaves out the tables and
# queue fields that no property reads. Memories stay arrays and logic stays at word level, where the
# proofs take a third to a half of the processor time they take at bit level.
[script]
nhr_drain: read_slang -f dv/formal/cal_nhr_formal.f --top cal_nhr_formal_top -G CHECK_ATOMIC=0 -G CHECK_BOUND=0 -G CHECK_PROT=0
nhr_bound: read_slang -f dv/formal/cal_nhr_formal.f --top cal_nhr_formal_top -G CHECK_ATOMIC=0 -G CHECK_DRAIN=0 -G CHECK_PROT=0
nhr_prot: read_slang --unroll-limit=100000 -f dv/formal/cal_nhr_formal.f --top cal_nhr_formal_top -G CHECK_ATOMIC=0 -G CHECK_DRAIN=0 -G CHECK_BOUND=0
nhr_atomic: read_slang -f dv/formal/cal_nhr_formal.f --top cal_nhr_formal_top -G CHECK_DRAIN=0 -G CHECK_BOUND=0 -G CHECK_PROT=0
nhr_reach: read_slang -f dv/formal/cal_nhr_formal.f --top cal_nhr_formal_top -G CHECK_DRAIN=0 -G CHECK_BOUND=0 -G CHECK_PROT=0
prep -top cal_nhr_formal_top
flatten
opt -fast
cone: select -set cone t:$check %ci*
cone: delete t:* @cone %d
cone: opt_clean -purge

[files]
rtl rtl
dv/models dv/models
dv/formal dv/formal
dv/checkers/cal_update_states_pkg.sv dv/checkers/cal_update_states_pkg.sv
