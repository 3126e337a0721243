// ============================================================================
// grm_scoreboard.sv : delivered packets checked against the model
// ============================================================================

// Included in grm_tb_pkg.

class grm_scoreboard;
  int unsigned errors = 0;
  int unsigned max_errors = 1;
  longint      checked = 0;
  byte_buf_t   buffer;
  bit          match_trace;

  // The packet that the model gives each delivery to, with +match_trace
  function new();
    match_trace = $test$plusargs("match_trace");
  endfunction

  function void error(string text);
    errors++;
    $display("ERROR [cycle %0d]: %s", tb_cycle, text);
    if (errors >= max_errors) $fatal(1, "stopping after %0d error(s)", errors);
  endfunction

  // Where a failing packet seems to come from, read from its tag
  function string trace(grm_packet got);
    string text;
    text = "";
    for (int offset = 0; offset < 2; offset++) begin
      int unsigned tag;
      grm_packet sent;
      if (got.bytes.size() < offset + 3) continue;
      tag = {8'd0, got.bytes[offset+2], got.bytes[offset+1], got.bytes[offset]};
      if (!sent_by_tag.exists(tag)) continue;
      sent = sent_by_tag[tag];
      text = {text, $sformatf("\n  %s tag %0d: sent on <%0d,%0d> in cycle %0d, %s, model VC on port %0d: %0d",
                              offset == 0 ? "deleted," : "whole,", tag, sent.port, sent.vc,
                              sent.first_cycle, sent.describe(), got.port,
                              model_out_vc(sent.port, sent.vc, got.port))};
    end
    text = {text, "\n  bytes:"};
    foreach (got.bytes[i]) begin
      if (i == 24) begin
        text = {text, " ..."};
        break;
      end
      text = {text, $sformatf(" %02h", got.bytes[i])};
    end
    return text;
  endfunction

  // A whole packet received on one output VC. The codec assembles packets per
  // VC, so bytes of two packets sharing an output VC would show up here as a
  // content mismatch.
  function void check_packet(int port, int vc, grm_packet pkt);
    int code;
    int len;
    len = pkt.bytes.size();
    if (len > MAX_BYTES) begin
      error($sformatf("<%0d,%0d>: packet of %0d bytes exceeds the check buffer", port, vc, len));
      return;
    end
    foreach (pkt.bytes[i]) buffer[i] = pkt.bytes[i];
    code = model_check_output(port, vc, buffer, len, int'(pkt.end_marker));
    checked++;
    if (match_trace)
      $display("MATCH [cycle %0d] <%0d,%0d> %0d bytes + %s: %s", tb_cycle, port, vc, len,
               pkt.end_marker == CTRL_EEP ? "EEP" : "EOP", model_message());
    case (code)
      CHECK_OK: ;
      CHECK_ORDER: error($sformatf("order: %s%s", model_message(), trace(pkt)));
      CHECK_WRONG_VC: error($sformatf("wrong output VC: %s%s", model_message(), trace(pkt)));
      CHECK_MISMATCH: error($sformatf("content: %s%s", model_message(), trace(pkt)));
      default: error($sformatf("unexpected packet: %s%s", model_message(), trace(pkt)));
    endcase
  endfunction

  function int unsigned outstanding();
    return model_expect_count();
  endfunction

  // Every expected packet arrived and nothing else is owed
  function void final_check();
    int unmatched;
    unmatched = model_unmatched_report(20);
    if (unmatched != 0) error($sformatf("%0d expected packet(s) never arrived", unmatched));
    $display("SCOREBOARD checked %0d, inputs %0d accepted, %0d spilled, %0d closed by EEP, %0d flushed, %0d framing",
             checked, model_count(COUNT_ACCEPTED), model_count(COUNT_SPILLED),
             model_count(COUNT_CLOSED), model_count(COUNT_FLUSHED), model_count(COUNT_FRAMING));
  endfunction
endclass

grm_scoreboard sb_h;

function automatic grm_scoreboard scoreboard();
  if (sb_h == null) sb_h = new();
  return sb_h;
endfunction
