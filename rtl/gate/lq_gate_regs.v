// ============================================================================
// lq_gate_regs.v : gate port registers and list bank access
// ============================================================================

module lq_gate_regs (
    input  wire        clk,
    input  wire        rst_n,
    // register access
    input  wire        rb_req,
    input  wire        rb_wr,
    input  wire [ 6:0] rb_addr,
    input  wire [31:0] rb_wdata,
    output reg         rb_ack,
    output reg         rb_err,
    output reg  [31:0] rb_rdata,
    // change state
    input  wire        admin_lock,
    input  wire        running,
    input  wire [ 7:0] gate_state,
    input  wire [ 7:0] oper_len,
    input  wire [63:0] oper_base,
    input  wire [31:0] oper_cycle,
    output reg         ctrl_en,
    output reg  [ 7:0] ctrl_static,
    output reg  [ 7:0] adm_len,
    output reg  [63:0] adm_base,
    output reg  [31:0] adm_cycle,
    output reg  [31:0] adm_ext,
    output reg  [63:0] chg_time,
    output wire        cmd_write,
    // list bank access
    input  wire        oper_sel,
    output wire        list_go,
    output wire        list_bank,
    output wire        list_we,
    output wire [ 6:0] list_addr,
    output wire [39:0] list_wdata,
    output wire        list_rd_bank,
    input  wire [39:0] list_rdata
);

  `include "lq_defs.vh"
  `include "lq_regs.vh"

  localparam integer ENTRY_W = LQ_NCLASS + LQ_GCL_IVL_W;

  reg [8:0] list_addr_q;
  reg [7:0] list_mask_q;
  reg [31:0] list_ivl_q;
  reg list_busy_q;
  reg list_we_q;
  reg list_cap_q;
  reg list_cap_bank_q;

  // ==========================================================================
  // Decode
  // ==========================================================================
  wire admin_addr = (rb_addr == LQ_GATE_ADMIN_LEN[6:0]) ||
      (rb_addr == LQ_GATE_ADMIN_BASE_LO[6:0]) || (rb_addr == LQ_GATE_ADMIN_BASE_HI[6:0]) ||
      (rb_addr == LQ_GATE_ADMIN_CYCLE[6:0]) || (rb_addr == LQ_GATE_ADMIN_EXT[6:0]) ||
      ((rb_addr == LQ_GATE_LIST_CMD[6:0]) && rb_wdata[0] && !list_addr_q[8]);
  wire rb_refused = rb_req && rb_wr && admin_lock && admin_addr;
  wire rb_write = rb_req && rb_wr && !rb_refused;
  wire wr_list_cmd = rb_write && (rb_addr == LQ_GATE_LIST_CMD[6:0]);

  assign cmd_write    = rb_write && (rb_addr == LQ_GATE_CMD[6:0]) && rb_wdata[0];
  assign list_bank    = list_addr_q[8] ? oper_sel : !oper_sel;
  assign list_go      = list_busy_q && !list_cap_q;
  assign list_we      = list_we_q;
  assign list_addr    = list_addr_q[6:0];
  assign list_wdata   = {list_ivl_q, list_mask_q};
  assign list_rd_bank = list_cap_bank_q;

  // ==========================================================================
  // Register writes and list access
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_en         <= 1'b0;
      ctrl_static     <= 8'hFF;
      adm_len         <= 8'd0;
      adm_base        <= 64'd0;
      adm_cycle       <= 32'd0;
      adm_ext         <= 32'd0;
      chg_time        <= 64'd0;
      list_addr_q     <= 9'd0;
      list_mask_q     <= 8'd0;
      list_ivl_q      <= 32'd0;
      list_busy_q     <= 1'b0;
      list_we_q       <= 1'b0;
      list_cap_q      <= 1'b0;
      list_cap_bank_q <= 1'b0;
    end else begin
      if (rb_write) begin
        case (rb_addr)
          LQ_GATE_CTRL[6:0]: begin
            ctrl_en     <= rb_wdata[0];
            ctrl_static <= rb_wdata[15:8];
          end
          LQ_GATE_ADMIN_LEN[6:0]:     adm_len <= rb_wdata[7:0];
          LQ_GATE_ADMIN_BASE_LO[6:0]: adm_base[31:0] <= rb_wdata;
          LQ_GATE_ADMIN_BASE_HI[6:0]: adm_base[63:32] <= rb_wdata;
          LQ_GATE_ADMIN_CYCLE[6:0]:   adm_cycle <= rb_wdata;
          LQ_GATE_ADMIN_EXT[6:0]:     adm_ext <= rb_wdata;
          LQ_GATE_CHANGE_LO[6:0]:     chg_time[31:0] <= rb_wdata;
          LQ_GATE_CHANGE_HI[6:0]:     chg_time[63:32] <= rb_wdata;
          LQ_GATE_LIST_ADDR[6:0]: begin
            if (!list_busy_q) begin
              list_addr_q <= {rb_wdata[8], 1'b0, rb_wdata[6:0]};
            end
          end
          LQ_GATE_LIST_MASK[6:0]: begin
            if (!list_busy_q) begin
              list_mask_q <= rb_wdata[7:0];
            end
          end
          LQ_GATE_LIST_IVL[6:0]: begin
            if (!list_busy_q) begin
              list_ivl_q <= rb_wdata;
            end
          end
          default:                    ;
        endcase
      end

      // The operational bank is read only, so a write command naming it is
      // dropped without a RAM access
      if (wr_list_cmd && !list_busy_q && !(rb_wdata[0] && list_addr_q[8])) begin
        list_busy_q <= 1'b1;
        list_we_q   <= rb_wdata[0];
        list_cap_q  <= 1'b0;
      end
      if (list_go) begin
        list_cap_bank_q <= list_bank;
        if (list_we_q) begin
          list_busy_q <= 1'b0;
        end else begin
          list_cap_q <= 1'b1;
        end
      end
      if (list_cap_q) begin
        list_mask_q <= list_rdata[7:0];
        list_ivl_q  <= list_rdata[ENTRY_W-1:8];
        list_cap_q  <= 1'b0;
        list_busy_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Register reads
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rb_ack   <= 1'b0;
      rb_err   <= 1'b0;
      rb_rdata <= 32'd0;
    end else begin
      rb_ack   <= rb_req;
      rb_err   <= rb_refused;
      rb_rdata <= 32'd0;
      if (rb_req) begin
        case (rb_addr)
          LQ_GATE_CTRL[6:0]: rb_rdata <= {16'd0, ctrl_static, 7'd0, ctrl_en};
          LQ_GATE_ADMIN_LEN[6:0]: rb_rdata <= {24'd0, adm_len};
          LQ_GATE_ADMIN_BASE_LO[6:0]: rb_rdata <= adm_base[31:0];
          LQ_GATE_ADMIN_BASE_HI[6:0]: rb_rdata <= adm_base[63:32];
          LQ_GATE_ADMIN_CYCLE[6:0]: rb_rdata <= adm_cycle;
          LQ_GATE_ADMIN_EXT[6:0]: rb_rdata <= adm_ext;
          LQ_GATE_CHANGE_LO[6:0]: rb_rdata <= chg_time[31:0];
          LQ_GATE_CHANGE_HI[6:0]: rb_rdata <= chg_time[63:32];
          LQ_GATE_CMD[6:0]: rb_rdata <= 32'd0;
          LQ_GATE_STATUS[6:0]: rb_rdata <= {16'd0, gate_state, 6'd0, running, admin_lock};
          LQ_GATE_OPER_LEN[6:0]: rb_rdata <= {24'd0, oper_len};
          LQ_GATE_OPER_BASE_LO[6:0]: rb_rdata <= oper_base[31:0];
          LQ_GATE_OPER_BASE_HI[6:0]: rb_rdata <= oper_base[63:32];
          LQ_GATE_OPER_CYCLE[6:0]: rb_rdata <= oper_cycle;
          LQ_GATE_LIST_ADDR[6:0]: rb_rdata <= {23'd0, list_addr_q};
          LQ_GATE_LIST_MASK[6:0]: rb_rdata <= {24'd0, list_mask_q};
          LQ_GATE_LIST_IVL[6:0]: rb_rdata <= list_ivl_q;
          LQ_GATE_LIST_CMD[6:0]: rb_rdata <= 32'd0;
          LQ_GATE_LIST_STATUS[6:0]: rb_rdata <= {31'd0, list_busy_q};
          default: rb_err <= 1'b1;
        endcase
      end
    end
  end

endmodule
