set ::pnr_corner_stage 5
source [file join [file dirname [info script]] pnr_corners.tcl]
set ::pnr_corner_stage 6
