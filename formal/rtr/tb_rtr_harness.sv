// ============================================================================
// tb_rtr_harness.sv  Random run of the router proof harnesses
// ============================================================================

module tb_rtr_harness;

  import hw_pkg::*;

  localparam int unsigned Vnets = 1;
  localparam int unsigned Vcs = Vnets * VcsPerVnet;
  localparam int unsigned VcWidth = $clog2(Vcs);
  localparam int unsigned Cycles = 20000;

  logic clk;
  logic rst_n;
  logic [1:0] src_want;
  logic [1:0][VcWidth-1:0] src_vc;
  flit_type_e [1:0] src_type;
  logic sink_want;
  logic [VcWidth-1:0] sink_vc;
  int unsigned seed;
  int unsigned flits;
  int unsigned single_flits;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  hw_rtr_pair #(
      .Vnets(Vnets)
  ) u_pair (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .src_want_i (src_want),
      .src_vc_i   (src_vc),
      .src_type_i (src_type),
      .sink_want_i(sink_want),
      .sink_vc_i  (sink_vc)
  );

  hw_rtr_single #(
      .Vnets(Vnets)
  ) u_single (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .src_want_i (src_want),
      .src_vc_i   (src_vc),
      .src_type_i (src_type),
      .sink_want_i(sink_want),
      .sink_vc_i  (sink_vc)
  );

  // Random stimulus, made legal inside the pair
  always @(negedge clk) begin
    for (int s = 0; s < 2; s++) begin
      src_want[s] <= ($urandom_range(3, 0) != 0);
      src_vc[s]   <= VcWidth'($urandom_range(Vcs - 1, 0));
      src_type[s] <= flit_type_e'(2'($urandom_range(3, 0)));
    end
    sink_want <= ($urandom_range(2, 0) != 0);
    sink_vc   <= VcWidth'($urandom_range(Vcs - 1, 0));
  end

  always @(posedge clk) begin
    if (rst_n && u_pair.b_out_flit[PORT_LOCAL].valid) begin
      flits <= flits + 1;
    end
    if (rst_n && u_single.out_flit[PORT_EAST].valid) begin
      single_flits <= single_flits + 1;
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    flits = 0;
    single_flits = 0;
    rst_n = 1'b0;
    src_want = '0;
    src_vc = '0;
    src_type = {FLIT_BODY, FLIT_BODY};
    sink_want = 1'b0;
    sink_vc = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (Cycles) @(posedge clk);
    if (flits < Cycles / 10 || single_flits < Cycles / 10) begin
      $error("only %0d and %0d flits delivered", flits, single_flits);
      $display("FAIL tb_rtr_harness: too few flits");
    end else begin
      $display("PASS tb_rtr_harness: %0d and %0d flits in %0d cycles", flits, single_flits, Cycles);
    end
    $finish;
  end

endmodule
