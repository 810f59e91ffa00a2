rtl/editor/cal_editor_pkg.sv
rtl/editor/cal_editor_label.sv
rtl/editor/cal_editor_steer.sv
rtl/editor/cal_editor_shift.sv
rtl/editor/cal_editor_rewrite.sv
rtl/editor/cal_editor_segbuf.sv
rtl/editor/cal_editor_pack.sv
rtl/editor/cal_editor_punt.sv
rtl/editor/cal_editor.sv
