// ============================================================================
// tb_repair_latency.sv  Spare request answer times seen at each cache
// ============================================================================

`timescale 1ns / 1ps

module tb_repair_latency
  import hw_pkg::*;
#(
    parameter int unsigned Clusters = 4
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input longint unsigned                cycle_i,
    // Cache request stream into the NI, and answer stream out of it
    input logic            [Clusters-1:0] req_valid_i,
    input logic            [Clusters-1:0] req_ready_i,
    input pkt_flit_t       [Clusters-1:0] req_flit_i,
    input logic            [Clusters-1:0] rsp_valid_i,
    input logic            [Clusters-1:0] rsp_ready_i,
    input pkt_flit_t       [Clusters-1:0] rsp_flit_i
);

  localparam int unsigned Tags = 1 << TagWidth;

  // Open requests by cluster and sequence number, from their first hand-over
  bit              open      [Clusters][Tags];
  longint unsigned open_since[Clusters][Tags];

  // Counts since the last clear
  int unsigned     requests  [Clusters];
  int unsigned     answers   [Clusters];
  int unsigned     measured  [Clusters];
  int unsigned     late      [Clusters];
  int unsigned     lost      [Clusters];
  longint unsigned worst     [Clusters];
  longint unsigned total     [Clusters];
  longint unsigned first_request;
  longint unsigned first_of  [Clusters];
  longint unsigned last_answer;
  bit              any_request;

  // Requests open now
  int unsigned     open_count[Clusters];

  function automatic void clear();
    foreach (requests[c]) begin
      requests[c] = 0;
      answers[c]  = 0;
      measured[c] = 0;
      late[c]     = 0;
      lost[c]     = 0;
      worst[c]    = 0;
      total[c]    = 0;
      first_of[c] = 0;
    end
    first_request = 0;
    last_answer   = 0;
    any_request   = 1'b0;
  endfunction

  initial begin
    foreach (open[c, t]) open[c][t] = 1'b0;
    foreach (open_count[c]) open_count[c] = 0;
    clear();
  end

  function automatic longint unsigned worst_all();
    longint unsigned value;
    value = 0;
    foreach (worst[c]) if (worst[c] > value) value = worst[c];
    return value;
  endfunction

  function automatic longint unsigned total_all();
    longint unsigned value;
    value = 0;
    foreach (total[c]) value += total[c];
    return value;
  endfunction

  function automatic int unsigned measured_all();
    int unsigned value;
    value = 0;
    foreach (measured[c]) value += measured[c];
    return value;
  endfunction

  function automatic int unsigned open_all();
    int unsigned value;
    value = 0;
    foreach (open_count[c]) value += open_count[c];
    return value;
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      // A fabric reset ends every request without an answer
      for (int c = 0; c < Clusters; c++) begin
        for (int t = 0; t < Tags; t++) begin
          if (open[c][t]) lost[c]++;
          open[c][t] = 1'b0;
        end
        open_count[c] = 0;
      end
    end else begin
      for (int c = 0; c < Clusters; c++) begin
        head_t head;
        if (req_valid_i[c] && req_ready_i[c] && req_flit_i[c].head) begin
          head = head_t'(req_flit_i[c].payload);
          if (requests[c] == 0) first_of[c] = cycle_i;
          requests[c]++;
          if (!any_request) first_request = cycle_i;
          any_request = 1'b1;
          if (!open[c][head.tag]) begin
            open[c][head.tag]       = 1'b1;
            open_since[c][head.tag] = cycle_i;
            open_count[c]++;
          end
        end
        if (rsp_valid_i[c] && rsp_ready_i[c] && rsp_flit_i[c].head) begin
          head = head_t'(rsp_flit_i[c].payload);
          if (head.mtype == MSG_SPARE_GRANT || head.mtype == MSG_SPARE_REFUSE) begin
            answers[c]++;
            if (open[c][head.tag]) begin
              longint unsigned latency;
              latency = cycle_i - open_since[c][head.tag];
              open[c][head.tag] = 1'b0;
              open_count[c]--;
              measured[c]++;
              total[c] += latency;
              if (latency > worst[c]) worst[c] = latency;
              last_answer = cycle_i;
            end else begin
              late[c]++;
            end
          end
        end
      end
    end
  end

endmodule
