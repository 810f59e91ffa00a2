// Resolver configuration registers towards the ingress and the hash.
interface cal_nhr_cfg_if;
  import cal_nhr_pkg::*;

  logic [      ETYPE_W-1:0]              etype;  // MPLS EtherType
  logic [              1:0][ETYPE_W-1:0] tag_type;
  logic [HASH_FIELDS_W-1:0]              hash_fields;
  logic [       HASH_W-1:0]              hash_seed;

  // One port per line, which the formatter would pack
  // verilog_format: off
  modport regs(
      output etype,
      output tag_type,
      output hash_fields,
      output hash_seed
  );
  modport use_cfg(
      input etype,
      input tag_type,
      input hash_fields,
      input hash_seed
  );
  // verilog_format: on
endinterface
