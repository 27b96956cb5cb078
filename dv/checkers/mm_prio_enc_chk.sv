// Output checks for mm_prio_enc, evaluated whenever the request changes.
module mm_prio_enc_chk #(
    parameter  int unsigned WIDTH   = 8,
    localparam int unsigned INDEX_W = (WIDTH > 1) ? $clog2(WIDTH) : 1
) (
    input logic [  WIDTH-1:0] request,
    input logic               valid,
    input logic [INDEX_W-1:0] index,
    input logic [  WIDTH-1:0] onehot
);

  // The encoder has no clock, so these are deferred immediate assertions
  always_comb begin
    if (!$isunknown(request)) begin
      valid_matches : assert final (valid == (|request));
      onehot_shape : assert final ($onehot0(onehot) && (onehot & ~request) == '0);
      onehot_lowest : assert final (((onehot - WIDTH'(1)) & request) == '0);
      index_matches : assert final (!valid || onehot[index]);
    end
  end

endmodule
