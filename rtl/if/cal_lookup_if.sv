// One pipe's lookup requests to its ILM replica and the responses, in order.
interface cal_lookup_if;
  import cal_pkg::*;

  logic            req_valid;
  cal_lookup_req_t req;
  logic            req_ready;  // low for a read in a write cycle
  logic            rsp_valid;
  cal_lookup_rsp_t rsp;

  modport pipe(output req_valid, output req, input req_ready, input rsp_valid, input rsp);
  modport ram(input req_valid, input req, output req_ready, output rsp_valid, output rsp);
  modport mon(input req_valid, input req, input req_ready, input rsp_valid, input rsp);
endinterface
