[tasks]
order
progress
atomic
commit
ops
fifo
content
reach

# Full proofs by k-induction: order, progress, atomic, ops, fifo and content. Bounded check: commit
# to depth 21, which reaches the first flip of the committed tag at step 12 but no retire write,
# lookup of committed content or second commit. The reach task looks for that sequence and is run by
# hand, because it takes far longer than the CI budget.
[options]
order: mode prove
order: depth 1
order: timeout 1200
progress: mode prove
progress: depth 8
progress: timeout 300
atomic: mode prove
atomic: depth 3
atomic: timeout 1200
commit: mode bmc
commit: depth 21
commit: timeout 900
ops: mode prove
ops: depth 2
ops: timeout 300
fifo: mode prove
fifo: depth 2
fifo: timeout 300
content: mode prove
content: depth 2
content: timeout 600
reach: mode cover
reach: depth 40

[engines]
order: smtbmc bitwuzla
progress: smtbmc yices
atomic: smtbmc bitwuzla
commit: abc bmc3
ops: smtbmc yices
fifo: smtbmc yices
content: smtbmc bitwuzla
reach: btor btormc

# The content model is simplified at word level before the proof. Since the engine's decode moved
# out of the sequencer, bitwuzla no longer finishes the induction step on the netlist as read within
# the timeout, although every register's next state is unchanged.
[script]
order: read_slang -f dv/formal/formal.f --top cal_formal_top -G RTL_ENGINE=0 -G CHECK_PROGRESS=0 -G CHECK_COMMIT=0 -G CHECK_ATOMIC=0 -G CHECK_OPS=0 -G CHECK_FIFO=0
progress: read_slang -f dv/formal/formal.f --top cal_formal_top -G RTL_ENGINE=0 -G CHECK_ORDER=0 -G CHECK_COMMIT=0 -G CHECK_ATOMIC=0 -G CHECK_OPS=0 -G CHECK_FIFO=0
atomic: read_slang -f dv/formal/formal.f -f rtl/update/update.f --top cal_formal_top -G CHECK_ORDER=0 -G CHECK_PROGRESS=0 -G CHECK_COMMIT=0 -G CHECK_OPS=0 -G CHECK_FIFO=0 -G DEFINED_OPS=0
commit: read_slang -f dv/formal/formal.f -f rtl/update/update.f --top cal_formal_top -G CHECK_ORDER=0 -G CHECK_PROGRESS=0 -G CHECK_ATOMIC=0 -G CHECK_OPS=0 -G CHECK_FIFO=0
fifo: read_slang -f dv/formal/formal.f -f rtl/update/update.f --top cal_formal_top -G CHECK_ORDER=0 -G CHECK_PROGRESS=0 -G CHECK_COMMIT=0 -G CHECK_ATOMIC=0 -G CHECK_OPS=0
reach: read_slang -f dv/formal/formal.f -f rtl/update/update.f --top cal_formal_top -G CHECK_ORDER=0 -G CHECK_PROGRESS=0 -G CHECK_ATOMIC=0 -G CHECK_OPS=0 -G CHECK_FIFO=0
ops: read_slang -f dv/formal/formal.f --top cal_formal_top -G RTL_ENGINE=0 -G CHECK_ORDER=0 -G CHECK_PROGRESS=0 -G CHECK_COMMIT=0 -G CHECK_ATOMIC=0 -G CHECK_FIFO=0
content: read_slang -f dv/formal/content.f --top cal_formal_content
content: prep -top cal_formal_content
content: opt -full
content: wreduce
content: opt_clean -purge
~content: prep -top cal_formal_top

[files]
rtl rtl
dv/models dv/models
dv/formal dv/formal
dv/checkers/cal_update_states_pkg.sv dv/checkers/cal_update_states_pkg.sv
