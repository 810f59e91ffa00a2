[tasks]
place
place_full
place_reach

# Full proofs by k-induction at 8 rows and at the shipped 128 rows. The induction closes from depth
# 2, and depth 8 makes the base case check the first eight steps from reset. The reach task must
# reach a kept frame of three rows, a kept frame of two rows followed by a start in its last beat,
# and a full ring.
[options]
place: mode prove
place: depth 8
place_full: mode prove
place_full: depth 8
place_reach: mode cover
place_reach: depth 8
timeout 300

[engines]
smtbmc bitwuzla

# The model is cut to the cone of the properties and assumptions, which leaves out the segment data
# and causes. The counts after the cut make sure that no property or assumption was lost with it.
[script]
place: read_slang -f dv/formal/cal_punt_formal.f --top cal_punt_formal_top -G CHECK_REACH=0
place_full: read_slang -f dv/formal/cal_punt_formal.f --top cal_punt_formal_top -G ROW_W=7 -G CHECK_REACH=0
place_reach: read_slang -f dv/formal/cal_punt_formal.f --top cal_punt_formal_top -G CHECK_RULES=0 -G CHECK_ROWS=0
prep -top cal_punt_formal_top
flatten
opt -fast
select -set cone t:$check %ci*
delete t:* @cone %d
opt_clean -purge
select -assert-count 11 t:$check r:FLAVOR=assume %i
place: select -assert-count 24 t:$check r:FLAVOR=assert %i
place_full: select -assert-count 24 t:$check r:FLAVOR=assert %i
place_reach: select -assert-count 3 t:$check r:FLAVOR=cover %i

[files]
rtl rtl
dv/formal dv/formal
