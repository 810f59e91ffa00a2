// Ingress unit: contract checker, admission, header parser and descriptor queue.
module cal_ingress
  import cal_pkg::*;
  import cal_ingress_pkg::*;
(
    input logic              clk,
    input logic              rst,
          cal_seg_bus_if.mon in_bus,
          cal_cfg_if.user    cfg,
          cal_dbuf_wr_if.src dbuf_wr,
          cal_desc_if.src    desc,
          cal_epoch_if.ing   epoch,
          cal_event_if.ing   events
);

  // CONTRACT AND TRACKING
  logic                         admit_first_ok;
  logic                         admit_second_ok;
  logic                         room_ge1;
  logic                         room_ge2;
  logic         [  ADMIT_W-1:0] admit_count;
  logic                         wr_valid;
  cal_dseg_t    [     SEGS-1:0] wr_seg;
  cal_hdr_job_t [ NUM_JOBS-1:0] job;
  logic                         capture_valid;
  logic         [SEG_IDX_W-1:0] capture_idx;

  cal_ingress_contract u_contract (
      .clk             (clk),
      .rst             (rst),
      .in_seg          (in_bus.seg),
      .admit_first_ok  (admit_first_ok),
      .admit_second_ok (admit_second_ok),
      .room_ge1        (room_ge1),
      .room_ge2        (room_ge2),
      .admit_count     (admit_count),
      .wr_valid        (wr_valid),
      .wr_seg          (wr_seg),
      .job             (job),
      .capture_valid   (capture_valid),
      .capture_idx     (capture_idx),
      .refused_contract(events.refused_contract),
      .refused_overflow(events.refused_overflow),
      .contract_events (events.contract_events),
      .input_valid     (events.input_valid),
      .input_cause     (events.input_cause),
      .input_place     (events.input_place)
  );

  assign dbuf_wr.valid = wr_valid;
  assign dbuf_wr.seg   = wr_seg;

  // ADMISSION
  cal_ingress_admit u_admit (
      .clk            (clk),
      .rst            (rst),
      .dbuf_free      (dbuf_wr.free),
      .write_now      (wr_valid),
      .key_release    (desc.key_release),
      .frame_release  (desc.frame_release),
      .admit_count    (admit_count),
      .admit_first_ok (admit_first_ok),
      .admit_second_ok(admit_second_ok),
      .room_ge1       (room_ge1),
      .room_ge2       (room_ge2)
  );

  // HEADER
  logic       [    SEGS-1:0][SEG_W-1:0] beat_data;
  logic       [NUM_JOBS-1:0]            res_valid;
  cal_parse_t [NUM_JOBS-1:0]            res;

  always_comb begin
    for (int s = 0; s < SEGS; s++) begin
      beat_data[s] = wr_seg[s].seg.data;
    end
  end

  cal_ingress_header u_header (
      .clk          (clk),
      .rst          (rst),
      .etype_mpls   (cfg.etype_mpls),
      .tag_type0    (cfg.tag_type0),
      .tag_type1    (cfg.tag_type1),
      .beat_data    (beat_data),
      .job          (job),
      .capture_valid(capture_valid),
      .capture_idx  (capture_idx),
      .res_valid    (res_valid),
      .res          (res)
  );

  // DESCRIPTORS
  cal_ingress_desc_queue u_queue (
      .clk       (clk),
      .rst       (rst),
      .res_valid (res_valid),
      .res       (res),
      .epoch_tag (epoch.tag),
      .epoch_base(epoch.base),
      .desc_valid(desc.valid),
      .desc      (desc.desc),
      .seq_next  (epoch.seq_next)
  );

endmodule
