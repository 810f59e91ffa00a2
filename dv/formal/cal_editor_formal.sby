[tasks]
punt
events
reach

# Bounded checks from reset: every step up to the depth is checked. The reach task must reach a full
# punt buffer (step 9) and five queued events (step 8) within the same depth.
[options]
punt: mode bmc
events: mode bmc
reach: mode cover
depth 11
timeout 600

[engines]
smtbmc bitwuzla

# The model is cut to the cone of the properties and assumptions at bit level, which leaves out the
# segment data, sequence numbers and plans that only feed the outputs. The counts after the cut make
# sure that no property or assumption was lost with it.
[script]
punt: read_slang -f dv/formal/cal_editor_formal.f --top cal_editor_formal_top -G CHECK_EVENT=0 -G CHECK_REACH=0
events: read_slang -f dv/formal/cal_editor_formal.f --top cal_editor_formal_top -G CHECK_PUNT=0 -G CHECK_REACH=0
reach: read_slang -f dv/formal/cal_editor_formal.f --top cal_editor_formal_top -G CHECK_PUNT=0 -G CHECK_EVENT=0
prep -top cal_editor_formal_top
flatten
memory_map
opt -fast
simplemap
opt_clean
select -set cone t:$check %ci*
delete t:* @cone %d
opt_clean -purge
select -assert-count 4 t:$check r:FLAVOR=assume %i
punt: select -assert-count 3 t:$check r:FLAVOR=assert %i
events: select -assert-count 3 t:$check r:FLAVOR=assert %i
reach: select -assert-count 3 t:$check r:FLAVOR=cover %i

[files]
rtl rtl
dv/formal dv/formal
