rtl/exception/cal_event_counters.sv
rtl/exception/cal_punt_place.sv
rtl/exception/cal_punt_queue.sv
rtl/exception/cal_sticky_first.sv
rtl/exception/cal_exception.sv
