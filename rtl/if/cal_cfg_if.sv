// Configuration registers seen by the data path.
interface cal_cfg_if;
  import cal_pkg::*;

  logic [ETYPE_W-1:0] etype_mpls;
  logic [ETYPE_W-1:0] tag_type0;
  logic [ETYPE_W-1:0] tag_type1;
  logic [  TTL_W-1:0] pipe_ttl;

  modport regs(output etype_mpls, output tag_type0, output tag_type1, output pipe_ttl);
  modport user(input etype_mpls, input tag_type0, input tag_type1, input pipe_ttl);
endinterface
