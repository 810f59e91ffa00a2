rtl/pkg/cal_pkg.sv
-f rtl/editor/editor.f
dv/formal/cal_editor_formal_top.sv
