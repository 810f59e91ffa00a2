// Results in sequence order from the scheduler to the editor.
interface cal_result_if;
  import cal_pkg::*;

  logic [PIPES-1:0] valid;  // valid[1] only with valid[0]
  cal_result_t [PIPES-1:0] res;  // res[0] is the next in sequence
  logic [PIPES-1:0] pop;  // pop[1] only with pop[0]

  modport src(output valid, output res, input pop);
  modport snk(input valid, input res, output pop);
  modport mon(input valid, input res, input pop);
endinterface
