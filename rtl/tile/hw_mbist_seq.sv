// ============================================================================
// hw_mbist_seq.sv  March element, address and operation sequencer
// ============================================================================

module hw_mbist_seq
  import hw_pkg::*;
  import hw_mbist_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // Run set-up
    input  logic                           start_i,
    input  march_algo_e                    algo_i,
    input  logic           [SramWidth-1:0] sram_i,
    input  logic           [          3:0] row_bits_i,
    input  logic           [          1:0] col_bits_i,
    input  march_program_t                 program_i,
    input  logic                           stop_i,
    input  logic                           test_en_i,
    // Test bus operations
    output sram_req_t                      sram_req_o,
    output mbist_probe_t                   probe_o,
    output logic                           running_o
);

  `include "hw_assert.svh"

  // ==========================================================================
  // Element fetch
  // ==========================================================================

  march_algo_e                 algo_q;
  logic        [SramWidth-1:0] sram_q;
  logic        [ RowWidth-1:0] row_max_q;
  logic        [ ColWidth-1:0] col_max_q;

  function automatic march_element_t fetch(march_algo_e algo, logic [ElementIndexWidth-1:0] index,
                                           march_program_t elements);
    unique case (algo)
      MARCH_C_MINUS: return march_c_minus(index);
      MARCH_CHECKER: return checkerboard(index);
      default:       return march_element_t'(elements[index]);
    endcase
  endfunction

  // ==========================================================================
  // Sequence state
  // ==========================================================================

  logic running_q, running_d;
  march_element_t element_q, element_d;
  march_element_t next_element_q, next_element_d;
  logic [ElementIndexWidth-1:0] index_q, index_d;
  logic [OpIndexWidth-1:0] op_index_q, op_index_d;
  logic [RowWidth-1:0] row_q, row_d;
  logic [ColWidth-1:0] col_q, col_d;

  logic           [RowWidth-1:0] row_max;
  logic           [ColWidth-1:0] col_max;
  march_element_t                first_element;
  march_element_t                second_element;
  march_element_t                following_element;
  logic                          last_op;
  logic                          last_address;
  logic                          last_element;
  logic                          issue;

  assign row_max = ~(RowWidth'('1) << row_bits_i);
  assign col_max = ~(ColWidth'('1) << col_bits_i);

  assign first_element = fetch(algo_i, '0, program_i);
  assign second_element = fetch(algo_i, ElementIndexWidth'(1), program_i);
  assign following_element = (index_q >= ElementIndexWidth'(ProgramElements - 2)) ? '0 : fetch(
      algo_q, index_q + ElementIndexWidth'(2), program_i
  );

  assign issue = running_q && !stop_i;
  assign last_op = (op_index_q == element_q.ops_m1);
  assign last_address = element_q.down ? (row_q == '0) && (col_q == '0)
                      : (row_q == row_max_q) && (col_q == col_max_q);
  assign last_element = !next_element_q.valid
                      || (index_q == ElementIndexWidth'(ProgramElements - 1));

  always_comb begin
    running_d      = running_q;
    element_d      = element_q;
    next_element_d = next_element_q;
    index_d        = index_q;
    op_index_d     = op_index_q;
    row_d          = row_q;
    col_d          = col_q;

    if (start_i) begin
      running_d      = 1'b1;
      element_d      = first_element;
      next_element_d = second_element;
      index_d        = '0;
      op_index_d     = '0;
      row_d          = first_element.down ? row_max : '0;
      col_d          = first_element.down ? col_max : '0;
    end else if (stop_i) begin
      running_d = 1'b0;
    end else if (running_q) begin
      op_index_d = op_index_q + 1'b1;
      if (last_op) begin
        op_index_d = '0;
        if (!last_address) begin
          // Next address, row-major
          if (element_q.down) begin
            col_d = col_q - 1'b1;
            if (col_q == '0) begin
              col_d = col_max_q;
              row_d = row_q - 1'b1;
            end
          end else begin
            col_d = col_q + 1'b1;
            if (col_q == col_max_q) begin
              col_d = '0;
              row_d = row_q + 1'b1;
            end
          end
        end else if (last_element) begin
          running_d = 1'b0;
        end else begin
          // Next element
          element_d      = next_element_q;
          next_element_d = following_element;
          index_d        = index_q + 1'b1;
          row_d          = next_element_q.down ? row_max_q : '0;
          col_d          = next_element_q.down ? col_max_q : '0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q      <= 1'b0;
      element_q      <= '0;
      next_element_q <= '0;
      index_q        <= '0;
      op_index_q     <= '0;
      row_q          <= '0;
      col_q          <= '0;
      algo_q         <= MARCH_C_MINUS;
      sram_q         <= '0;
      row_max_q      <= '0;
      col_max_q      <= '0;
    end else begin
      running_q      <= running_d;
      element_q      <= element_d;
      next_element_q <= next_element_d;
      index_q        <= index_d;
      op_index_q     <= op_index_d;
      row_q          <= row_d;
      col_q          <= col_d;
      if (start_i) begin
        algo_q    <= algo_i;
        sram_q    <= sram_i;
        row_max_q <= row_max;
        col_max_q <= col_max;
      end
    end
  end

  // ==========================================================================
  // Operation register
  // ==========================================================================

  march_op_e                     operation;
  logic      [SramDataWidth-1:0] data;
  sram_req_t sram_req_q, sram_req_d;
  mbist_probe_t probe_q, probe_d;

  assign operation = march_op_e'(element_q.ops[op_index_q]);
  assign data      = background(element_q.bg, row_q[0], col_q[0]) ^ {SramDataWidth{operation[0]}};

  always_comb begin
    sram_req_d         = '0;
    sram_req_d.test_en = test_en_i;
    probe_d            = '0;
    if (issue) begin
      sram_req_d.req   = 1'b1;
      sram_req_d.write = operation[1];
      sram_req_d.sram  = sram_q;
      sram_req_d.row   = row_q;
      sram_req_d.col   = col_q;
      if (operation[1]) begin
        sram_req_d.wdata = data;
      end else begin
        probe_d.read     = 1'b1;
        probe_d.row      = row_q;
        probe_d.col      = col_q;
        probe_d.expected = data;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sram_req_q <= '0;
      probe_q    <= '0;
    end else begin
      sram_req_q <= sram_req_d;
      probe_q    <= probe_d;
    end
  end

  assign sram_req_o = sram_req_q;
  assign probe_o    = probe_q;
  assign running_o  = running_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `HW_ASSERT(MarchRowInRange_A, sram_req_o.req |-> sram_req_o.row <= row_max_q)
  `HW_ASSERT(MarchColInRange_A, sram_req_o.req |-> sram_req_o.col <= col_max_q)
  `HW_ASSERT(MarchSramFixed_A, sram_req_o.req |-> sram_req_o.sram == sram_q)
  `HW_ASSERT(MarchTestEnable_A, sram_req_o.req |-> sram_req_o.test_en)
  `HW_ASSERT(MarchNoBubble_A, issue |=> sram_req_o.req)
  `HW_ASSERT(MarchElementValid_A, running_q |-> element_q.valid)
  `HW_ASSERT(MarchStateRange_A, running_q |-> (row_q <= row_max_q) && (col_q <= col_max_q))
  `HW_ASSERT(MarchOpInElement_A, running_q |-> op_index_q <= element_q.ops_m1)
  `HW_ASSERT(MarchStartIdle_A, start_i |-> !running_q)
  `HW_ASSERT(MarchReadData_A, sram_req_o.req && !sram_req_o.write |-> probe_o.read)
  `HW_ASSERT_KNOWN(MarchReqKnown_A, sram_req_o.req)

endmodule
