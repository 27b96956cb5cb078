// REBUILD STEP TIMES
// Each step of a rebuild, and each pass of its journal side, prints its length when it ends. The
// names follow the state encodings of mm_rebuild and mm_rebuild_journal.
logic [3:0] rebuild_step_q = '0;
logic [3:0] journal_pass_q = '0;
longint unsigned rebuild_step_started = 0;
longint unsigned journal_pass_started = 0;

function automatic string rebuild_step_label(logic [3:0] step);
  case (step)
    4'd2: return "replay";
    4'd3: return "scan";
    4'd4: return "maps";
    4'd5: return "copy";
    4'd7: return "count";
    4'd8: return "load";
    4'd9: return "swap";
    default: return "";
  endcase
endfunction

function automatic string journal_pass_label(logic [3:0] pass);
  case (pass)
    4'd1: return "newest";
    4'd4: return "walk";
    4'd8: return "chain";
    4'd11: return "replay";
    default: return "";
  endcase
endfunction

always @(posedge clk) begin
  logic [3:0] step;
  logic [3:0] pass;
  step = u_dut.u_rebuild.state_q;
  pass = u_dut.u_rebuild.u_journal.state_q;
  if (step != rebuild_step_q) begin
    if (rebuild_step_label(rebuild_step_q) != "") begin
      $display("COVER rebuild step %s took %0d cycles", rebuild_step_label(rebuild_step_q),
               cycle - rebuild_step_started);
    end
    rebuild_step_started = cycle;
  end
  if (pass != journal_pass_q) begin
    if (journal_pass_label(journal_pass_q) != "") begin
      $display("COVER rebuild journal pass %s took %0d cycles", journal_pass_label(journal_pass_q),
               cycle - journal_pass_started);
    end
    journal_pass_started = cycle;
  end
  rebuild_step_q <= step;
  journal_pass_q <= pass;
end
