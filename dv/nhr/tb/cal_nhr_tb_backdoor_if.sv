// Direct writes into the resolver's table RAMs, which the testbench applies at the next clock edge.
interface cal_nhr_tb_backdoor_if (
    input logic clk
);
  localparam int REQUESTS = 256;
  localparam int TABLES = 8;

  bit available;              // the RAM paths are compiled in
  bit planted;                // content has been planted since time zero
  int unsigned words[TABLES]; // words of each table, by the testbench package's table numbers

  // Requests of one apply(), each taken by the block that owns its table, pipe and row
  int count;
  int pipe[REQUESTS];
  int table_id[REQUESTS];
  int unsigned index[REQUESTS];
  logic [38:0] value[REQUESTS];
  logic [38:0] mask[REQUESTS];
  bit done[REQUESTS];

  function automatic bit add(int pipe_, int table_, int unsigned index_, logic [38:0] value_, logic [38:0] mask_);
    if (count >= REQUESTS || table_ < 0 || table_ >= TABLES || index_ >= words[table_]) return 0;
    pipe[count] = pipe_;
    table_id[count] = table_;
    index[count] = index_;
    value[count] = value_;
    mask[count] = mask_;
    done[count] = 1'b0;
    count++;
    return 1;
  endfunction

  // Returns the number of requests that no RAM took
  task automatic apply(output int missed);
    planted = 1'b1;
    repeat (2) @(posedge clk);
    missed = 0;
    for (int i = 0; i < count; i++) if (!done[i]) missed++;
    count = 0;
  endtask
endinterface
