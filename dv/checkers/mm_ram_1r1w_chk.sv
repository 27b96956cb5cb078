// Control checks for mm_ram_1r1w.
module mm_ram_1r1w_chk #(
    parameter  int unsigned DEPTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic              clk,
    input logic              rst_n,
    input logic              rd_en,
    input logic [ADDR_W-1:0] rd_addr,
    input logic              wr_en,
    input logic [ADDR_W-1:0] wr_addr
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n); enable_known :
  assert property (!$isunknown({rd_en, wr_en}));

  read_known :
  assert property (rd_en |-> !$isunknown(rd_addr));

  write_known :
  assert property (wr_en |-> !$isunknown(wr_addr));

  read_in_range :
  assert property (rd_en |-> rd_addr <= ADDR_W'(DEPTH - 1));

  write_in_range :
  assert property (wr_en |-> wr_addr <= ADDR_W'(DEPTH - 1));

endmodule
