// Completes a flush once every journal record accepted before it is acknowledged.
module mm_ckpt_flush
  import mm_pkg::*;
#(
    parameter int unsigned SOURCES = 8,
    parameter logic [SOURCES-1:0] HELD_SOURCES = '1  // producers whose waiting record counts
) (
    input logic clk,
    input logic rst_n,

    input logic cleared,  // the format clear restarted the sequence numbers
    input logic restart,  // the rebuild set the head
    input journal_seq_t restart_seq,

    input logic [SOURCES-1:0] event_valid,
    input logic accept,
    input logic [$clog2(SOURCES)-1:0] grant_index,
    input journal_seq_t head_seq,  // sequence number of the record accepted in this cycle
    input logic ack_pop,

    input  logic cmd_ckpt_flush_valid,
    output logic cmd_ckpt_flush_ready,
    output logic ckpt_cmd_flush_done
);

  typedef enum logic [1:0] {
    FLUSH_IDLE = 2'd0,
    FLUSH_HOLD = 2'd1,
    FLUSH_WAIT = 2'd2
  } flush_state_e;

  flush_state_e state_q;
  logic [SOURCES-1:0] held_q;
  logic [SOURCES-1:0] held_next;
  logic [SOURCES-1:0] granted;
  journal_seq_t target_q;
  journal_seq_t acked_seq_q;
  journal_seq_t behind;
  logic take;
  logic reached;

  // ACKNOWLEDGED SEQUENCE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acked_seq_q <= '0;
    end else if (cleared) begin
      acked_seq_q <= '0;
    end else if (restart) begin
      acked_seq_q <= restart_seq;
    end else if (ack_pop) begin
      acked_seq_q <= acked_seq_q + journal_seq_t'(1);
    end
  end

  // TARGET
  // The target is the sequence number after the newest record accepted when the flush arrives. A
  // record already offered by a producer at that moment may belong to the flushed commands, so the
  // target moves past it once it is accepted.
  assign take = cmd_ckpt_flush_valid && cmd_ckpt_flush_ready;
  assign cmd_ckpt_flush_ready = state_q == FLUSH_IDLE;

  always_comb begin
    granted = '0;
    granted[grant_index] = accept;
  end

  assign held_next = take ? event_valid & HELD_SOURCES & ~granted : held_q & ~granted;
  assign behind = target_q - acked_seq_q;
  assign reached = behind == '0 || behind[MM_JOURNAL_SEQ_W-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= FLUSH_IDLE;
      held_q <= '0;
      target_q <= '0;
      ckpt_cmd_flush_done <= 1'b0;
    end else begin
      ckpt_cmd_flush_done <= 1'b0;
      held_q <= held_next;
      if (take || (held_q & granted) != '0) begin
        target_q <= head_seq + journal_seq_t'(accept);
      end
      case (state_q)
        FLUSH_IDLE: begin
          if (take) begin
            state_q <= held_next == '0 ? FLUSH_WAIT : FLUSH_HOLD;
          end
        end
        FLUSH_HOLD: begin
          if (held_next == '0) begin
            state_q <= FLUSH_WAIT;
          end
        end
        FLUSH_WAIT: begin
          if (reached || cleared) begin
            state_q <= FLUSH_IDLE;
            ckpt_cmd_flush_done <= 1'b1;
          end
        end
        default: state_q <= FLUSH_IDLE;
      endcase
    end
  end

endmodule
