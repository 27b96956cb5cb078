// Control checks for mm_ram_1p.
module mm_ram_1p_chk #(
    parameter  int unsigned DEPTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic              clk,
    input logic              rst_n,
    input logic              en,
    input logic              we,
    input logic [ADDR_W-1:0] addr
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n); enable_known :
  assert property (!$isunknown(en));

  access_known :
  assert property (en |-> !$isunknown({we, addr}));

  address_in_range :
  assert property (en |-> addr <= ADDR_W'(DEPTH - 1));

endmodule
