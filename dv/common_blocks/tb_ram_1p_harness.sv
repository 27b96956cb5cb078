// Drives one mm_ram_1p against an array model.
module tb_ram_1p_harness
  import tb_common_blocks_pkg::*;
#(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        traffic,
    input  int unsigned seed,
    input  int unsigned load_percent,
    input  int unsigned ready_percent,
    output int unsigned errors,
    output int unsigned transfers,
    output logic        idle
);

  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wr_data;
  logic [ WIDTH-1:0] rd_data;
  logic [ WIDTH-1:0] model         [DEPTH];
  bit                written       [DEPTH];
  bit                read_pending;
  bit                read_known;
  logic [ WIDTH-1:0] read_expected;
  logic [ADDR_W-1:0] read_addr;

  mm_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .en     (en),
      .we     (we),
      .addr   (addr),
      .wr_data(wr_data),
      .rd_data(rd_data)
  );

  // STIMULUS
  // The contents are kept through reset, so a read right after reset checks data written before.
  initial begin
    static bit reset_seen = 1'b1;
    static bit first_edge;
    void'($urandom(seed));
    en      = 1'b0;
    we      = 1'b0;
    addr    = '0;
    wr_data = '0;
    forever begin
      @(negedge clk);
      first_edge = reset_seen && rst_n;
      reset_seen = !rst_n;
      en         = !rst_n || first_edge || (traffic && chance(load_percent));
      we         = rst_n && chance(40);
      addr       = ADDR_W'($urandom_range(DEPTH - 1));
      wr_data    = WIDTH'(random_bits());
    end
  end

  // MODEL AND CHECKS
  initial begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      written[entry] = 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending = 1'b0;
    end else begin
      if (read_pending && read_known) begin
        if (rd_data != read_expected) begin
          $error("ram_1p %0dx%0d: read %0h at %0d, expected %0h", DEPTH, WIDTH, rd_data, read_addr,
                 read_expected);
          errors++;
        end
        transfers++;
      end
      read_pending = en && !we;
      if (read_pending) begin
        read_addr     = addr;
        read_known    = written[addr];
        read_expected = model[addr];
      end
      if (en && we) begin
        model[addr]   = wr_data;
        written[addr] = 1'b1;
      end
    end
  end

  assign idle = 1'b1;

endmodule
