// Two-entry skid buffer that registers valid, ready and data.
module mm_skid #(
    parameter int unsigned WIDTH = 8
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  logic             main_valid_q;
  logic [WIDTH-1:0] main_data_q;
  logic             skid_valid_q;
  logic [WIDTH-1:0] skid_data_q;
  logic             push;
  logic             main_free;
  logic             main_data_en;
  logic             skid_data_en;

  assign push         = in_valid && in_ready;
  assign main_free    = !main_valid_q || out_ready;
  assign main_data_en = main_free && (skid_valid_q || push);
  assign skid_data_en = !main_free && push;

  // VALID FLAGS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      if (main_free) begin
        main_valid_q <= skid_valid_q || push;
      end
      if (main_free) begin
        skid_valid_q <= 1'b0;
      end else if (push) begin
        skid_valid_q <= 1'b1;
      end
    end
  end

  // DATA
  always_ff @(posedge clk) begin
    if (main_data_en) begin
      main_data_q <= skid_valid_q ? skid_data_q : in_data;
    end
    if (skid_data_en) begin
      skid_data_q <= in_data;
    end
  end

  assign in_ready  = !skid_valid_q;
  assign out_valid = main_valid_q;
  assign out_data  = main_data_q;

endmodule
