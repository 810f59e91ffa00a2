rtl/common/cal_fifo.sv
rtl/common/cal_fifo_ram.sv
rtl/common/cal_sram_sp.sv
rtl/common/cal_sram_bank.sv
rtl/common/cal_rf_2p_parity.sv
rtl/common/cal_rf_2p_mapped.sv
rtl/common/cal_rf_2p.sv
rtl/common/cal_write_slot.sv
rtl/common/cal_epoch_select.sv
rtl/common/cal_read_progress.sv
