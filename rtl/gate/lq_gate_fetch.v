// ============================================================================
// lq_gate_fetch.v : gate list banks and the walker's entry reads
// ============================================================================

module lq_gate_fetch (
    input  wire        clk,
    input  wire        rst_n,
    // walker side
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
    // register side
    input  wire        list_go,
    input  wire        list_bank,
    input  wire        list_we,
    input  wire [ 6:0] list_addr,
    input  wire [39:0] list_wdata,
    input  wire        list_rd_bank,
    output wire [39:0] list_rdata
);

  `include "lq_defs.vh"

  localparam integer ENTRY_W = LQ_NCLASS + LQ_GCL_IVL_W;

  reg [6:0] idx_q;
  reg [2:0] issued_gen_q;
  reg a_q;
  reg [2:0] a_gen_q;
  reg a_last_q;
  reg a_bank_q;

  reg [2:0] fb_gen_q[0:2];
  reg [2:0] fb_last_q;
  reg [7:0] fb_mask_q[0:2];
  reg [31:0] fb_ivl_q[0:2];
  reg [1:0] fb_cnt_q;

  wire [ENTRY_W-1:0] bank_rdata[0:1];

  // A new generation restarts the reads at entry 0
  wire [6:0] issue_idx = (gen != issued_gen_q) ? 7'd0 : idx_q;
  wire issue_last = ({1'b0, issue_idx} == (oper_len - 8'd1));
  wire               issue = run && ({1'b0, fb_cnt_q} + {2'b00, a_q} <= 3'd2) &&
                             !(list_go && list_bank == oper_sel);

  // ==========================================================================
  // Banks
  // ==========================================================================
  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      wire csr_hit = list_go && (list_bank == bank[0]);
      wire walk_hit = issue && (oper_sel == bank[0]);

      lq_ram_1p #(
          .DEPTH(LQ_GCL_ENTRIES),
          .WIDTH(ENTRY_W)
      ) u_bank (
          .clk  (clk),
          .rst_n(rst_n),
          .en   (csr_hit || walk_hit),
          .we   (csr_hit && list_we),
          .addr (csr_hit ? list_addr : issue_idx),
          .wdata(list_wdata),
          .rdata(bank_rdata[bank])
      );
    end
  endgenerate

  assign list_rdata = bank_rdata[list_rd_bank];

  // ==========================================================================
  // Reads ahead and entry FIFO
  // ==========================================================================
  // The FIFO shifts on every pop, so its head always sits in entry 0 and
  // reaches the walker's compares straight from a register.
  wire [1:0] fb_wr = fb_cnt_q - {1'b0, pop};

  assign head_valid = (fb_cnt_q != 2'd0);
  assign head_gen   = fb_gen_q[0];
  assign head_last  = fb_last_q[0];
  assign head_mask  = fb_mask_q[0];
  assign head_ivl   = fb_ivl_q[0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idx_q        <= 7'd0;
      issued_gen_q <= 3'd0;
      a_q          <= 1'b0;
      a_gen_q      <= 3'd0;
      a_last_q     <= 1'b0;
      a_bank_q     <= 1'b0;
      fb_gen_q[0]  <= 3'd0;
      fb_gen_q[1]  <= 3'd0;
      fb_gen_q[2]  <= 3'd0;
      fb_last_q    <= 3'd0;
      fb_mask_q[0] <= 8'd0;
      fb_mask_q[1] <= 8'd0;
      fb_mask_q[2] <= 8'd0;
      fb_ivl_q[0]  <= 32'd0;
      fb_ivl_q[1]  <= 32'd0;
      fb_ivl_q[2]  <= 32'd0;
      fb_cnt_q     <= 2'd0;
    end else begin
      a_q <= issue;
      if (issue) begin
        idx_q        <= issue_last ? 7'd0 : issue_idx + 7'd1;
        issued_gen_q <= gen;
        a_gen_q      <= gen;
        a_last_q     <= issue_last;
        a_bank_q     <= oper_sel;
      end

      if (a_q && fb_wr == 2'd0) begin
        fb_gen_q[0]  <= a_gen_q;
        fb_last_q[0] <= a_last_q;
        fb_mask_q[0] <= bank_rdata[a_bank_q][7:0];
        fb_ivl_q[0]  <= bank_rdata[a_bank_q][ENTRY_W-1:8];
      end else if (pop) begin
        fb_gen_q[0]  <= fb_gen_q[1];
        fb_last_q[0] <= fb_last_q[1];
        fb_mask_q[0] <= fb_mask_q[1];
        fb_ivl_q[0]  <= fb_ivl_q[1];
      end
      if (a_q && fb_wr == 2'd1) begin
        fb_gen_q[1]  <= a_gen_q;
        fb_last_q[1] <= a_last_q;
        fb_mask_q[1] <= bank_rdata[a_bank_q][7:0];
        fb_ivl_q[1]  <= bank_rdata[a_bank_q][ENTRY_W-1:8];
      end else if (pop) begin
        fb_gen_q[1]  <= fb_gen_q[2];
        fb_last_q[1] <= fb_last_q[2];
        fb_mask_q[1] <= fb_mask_q[2];
        fb_ivl_q[1]  <= fb_ivl_q[2];
      end
      if (a_q && fb_wr == 2'd2) begin
        fb_gen_q[2]  <= a_gen_q;
        fb_last_q[2] <= a_last_q;
        fb_mask_q[2] <= bank_rdata[a_bank_q][7:0];
        fb_ivl_q[2]  <= bank_rdata[a_bank_q][ENTRY_W-1:8];
      end
      fb_cnt_q <= fb_cnt_q + {1'b0, a_q} - {1'b0, pop};
    end
  end

endmodule
