// Find-first-set encoder, lowest index wins.
module mm_prio_enc #(
    parameter  int unsigned WIDTH   = 8,
    localparam int unsigned INDEX_W = (WIDTH > 1) ? $clog2(WIDTH) : 1
) (
    input  logic [  WIDTH-1:0] request,
    output logic               valid,
    output logic [INDEX_W-1:0] index,
    output logic [  WIDTH-1:0] onehot
);

  assign valid  = |request;
  assign onehot = request & ~(request - WIDTH'(1));

  always_comb begin
    index = '0;
    for (int bit_index = WIDTH - 1; bit_index >= 0; bit_index--) begin
      if (request[bit_index]) begin
        index = INDEX_W'(bit_index);
      end
    end
  end

endmodule
