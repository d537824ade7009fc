// ============================================================================
// lq_gate_fetch_free.v : entry queue head of any value, for the walker proof
// ============================================================================

// Stands in for lq_gate_fetch in the walker proof. The head holds until it is
// popped and then takes any value, so the proof covers every list.
module lq_gate_fetch (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        run,
    input  wire        oper_sel,
    input  wire [ 7:0] oper_len,
    input  wire [ 2:0] gen,
    output wire        head_valid,
    output wire [ 2:0] head_gen,
    output wire        head_last,
    output wire [ 7:0] head_mask,
    output wire [31:0] head_ivl,
    input  wire        pop,
    input  wire        list_go,
    input  wire        list_bank,
    input  wire        list_we,
    input  wire [ 6:0] list_addr,
    input  wire [39:0] list_wdata,
    input  wire        list_rd_bank,
    output wire [39:0] list_rdata
);

  reg         valid_q;
  reg  [ 2:0] gen_q;
  reg         last_q;
  reg  [ 7:0] mask_q;
  reg  [31:0] ivl_q;

  wire        any_valid = $anyseq;
  wire [ 2:0] any_gen = $anyseq;
  wire        any_last = $anyseq;
  wire [ 7:0] any_mask = $anyseq;
  wire [31:0] any_ivl = $anyseq;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      gen_q   <= 3'd0;
      last_q  <= 1'b0;
      mask_q  <= 8'd0;
      ivl_q   <= 32'd0;
    end else if (!valid_q || pop) begin
      valid_q <= any_valid && run;
      gen_q   <= any_gen;
      last_q  <= any_last;
      mask_q  <= any_mask;
      ivl_q   <= any_ivl;
    end
  end

  assign head_valid = valid_q;
  assign head_gen   = gen_q;
  assign head_last  = last_q;
  assign head_mask  = mask_q;
  assign head_ivl   = ivl_q;
  assign list_rdata = 40'd0;

endmodule
