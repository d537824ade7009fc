// ============================================================================
// lq_fwd.v : forwarding stage with VLAN table and group masks
// ============================================================================

module lq_fwd (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         in_valid,
    input  wire [335:0] in_rec,
    output reg          out_valid,
    output reg  [335:0] out_rec,
    input  wire         learn_valid,
    input  wire [ 47:0] learn_mac,
    input  wire [ 11:0] learn_vid,
    input  wire [  3:0] learn_port,
    input  wire         rb_req,
    input  wire         rb_wr,
    input  wire [ 11:0] rb_addr,
    input  wire [ 31:0] rb_wdata,
    output reg          rb_ack,
    output reg          rb_err,
    output reg  [ 31:0] rb_rdata,
    output wire [ 15:0] irq_evt,
    output wire         init_done
);

  `include "lq_defs.vh"
  `include "lq_regs.vh"

  localparam integer VLAN_W = 2 * LQ_PMASK_W;
  localparam [1:0] PHASE_LOOKUP_DA = 2'd0;
  localparam [1:0] PHASE_LOOKUP_SA = 2'd1;
  localparam [1:0] PHASE_VLAN_OP = 2'd2;
  localparam [1:0] PHASE_GROUP = 2'd3;
  localparam [1:0] PHASE_GROUP_OP = 2'd1;

  localparam [1:0] CTRL_RESET = 2'b11;
  localparam [23:0] STEP_RESET = 24'h010000;
  localparam [2:0] PORT_RESET = 3'b111;
  localparam integer PORT_CONFIG_FORWARD = 0;
  localparam integer PORT_CONFIG_LEARN = 1;
  localparam integer PORT_CONFIG_INGRESS = 2;

  localparam integer DATA_GROUP_BIT = 12;
  localparam integer DATA_STATIC_BIT = 13;
  localparam integer DATA_AGE_BIT = 14;

  // ==========================================================================
  // Registers
  // ==========================================================================
  reg  [ 1:0] ctrl_q;
  reg  [23:0] age_step_q;
  reg  [ 2:0] port_cfg_q   [0:LQ_NPORT-1];
  reg  [31:0] mact_key0_q;
  reg  [27:0] mact_key1_q;
  reg  [15:0] mact_data_q;
  reg  [11:0] vlan_addr_q;
  reg  [VLAN_W-1:0] vlan_data_q;
  reg  [ 7:0] group_addr_q;
  reg  [LQ_PMASK_W-1:0] group_data_q;

  reg  [LQ_PMASK_W-1:0] fwd_ports;
  integer port_index;
  always @(*) begin
    for (port_index = 0; port_index < LQ_NPORT; port_index = port_index + 1) begin
      fwd_ports[port_index] = port_cfg_q[port_index][PORT_CONFIG_FORWARD];
    end
  end

  // ==========================================================================
  // Slot phase
  // ==========================================================================
  reg [1:0] phase_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= 2'd0;
    end else begin
      phase_q <= phase_q + 2'd1;
    end
  end

  // ==========================================================================
  // Header stages
  // ==========================================================================
  // A waits for phase 0, B holds the header through its slot, and the
  // result is formed in the next phase 0.
  reg                  a_valid_q;
  reg  [LQ_PREC_W-1:0] a_record_q;
  reg                  b_valid_q;
  reg  [LQ_PREC_W-1:0] b_record_q;

  wire                 issue = a_valid_q && (phase_q == PHASE_LOOKUP_DA);
  wire                 a_direct = a_record_q[LQ_PREC_DIRECT_BIT];
  wire                 b_direct = b_record_q[LQ_PREC_DIRECT_BIT];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid_q <= 1'b0;
      b_valid_q <= 1'b0;
    end else begin
      a_valid_q <= in_valid || (a_valid_q && !issue);
      if (phase_q == PHASE_LOOKUP_DA) begin
        b_valid_q <= issue;
      end
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      a_record_q <= in_rec;
    end
    if (issue) begin
      b_record_q <= a_record_q;
    end
  end

  // ==========================================================================
  // MAC table
  // ==========================================================================
  wire        da_hit;
  wire [15:0] da_data;
  wire        sa_hit;
  wire [15:0] sa_data;
  wire        mact_busy;
  wire        mact_done;
  wire        mact_ok;
  wire        mact_fail;
  wire [12:0] mact_result_index;
  wire [47:0] mact_result_mac;
  wire [11:0] mact_result_vid;
  wire [15:0] mact_result_data;
  wire [31:0] count_learned;
  wire [31:0] count_learn_fail;
  wire [31:0] count_entries;
  wire [31:0] count_aged;
  wire        learn_fail_event;
  wire        mact_init_done;
  wire        mact_start;

  lq_fwd_mact u_mact (
      .clk             (clk),
      .rst_n           (rst_n),
      .phase           (phase_q),
      .lookup_da_valid (issue && !a_direct),
      .lookup_da       (a_record_q[LQ_PREC_DA_LSB+:LQ_PREC_DA_W]),
      .lookup_da_vid   (a_record_q[LQ_PREC_VID_LSB+:LQ_PREC_VID_W]),
      .lookup_sa_valid (b_valid_q && (phase_q == PHASE_LOOKUP_SA) && !b_direct),
      .lookup_sa       (b_record_q[LQ_PREC_SA_LSB+:LQ_PREC_SA_W]),
      .lookup_sa_vid   (b_record_q[LQ_PREC_VID_LSB+:LQ_PREC_VID_W]),
      .da_hit          (da_hit),
      .da_data         (da_data),
      .sa_hit          (sa_hit),
      .sa_data         (sa_data),
      .learn_valid     (learn_valid),
      .learn_mac       (learn_mac),
      .learn_vid       (learn_vid),
      .learn_port      (learn_port),
      .age_enable      (ctrl_q[1]),
      .age_step        (age_step_q),
      .op_start        (mact_start),
      .op_code         (rb_wdata[2:0]),
      .op_index        (rb_wdata[28:16]),
      .op_mac          ({mact_key1_q[15:0], mact_key0_q}),
      .op_vid          (mact_key1_q[27:16]),
      .op_data         (mact_data_q),
      .op_busy         (mact_busy),
      .op_done         (mact_done),
      .op_ok           (mact_ok),
      .op_fail         (mact_fail),
      .op_result_index (mact_result_index),
      .op_result_mac   (mact_result_mac),
      .op_result_vid   (mact_result_vid),
      .op_result_data  (mact_result_data),
      .count_learned   (count_learned),
      .count_learn_fail(count_learn_fail),
      .count_entries   (count_entries),
      .count_aged      (count_aged),
      .learn_fail_event(learn_fail_event),
      .init_done       (mact_init_done)
  );

  // ==========================================================================
  // VLAN table and group masks
  // ==========================================================================
  reg vlan_pending_q;
  reg vlan_write_q;
  reg vlan_readback_q;
  reg group_pending_q;
  reg group_write_q;
  reg group_readback_q;
  reg [LQ_VID_W-1:0] vlan_sweep_q;
  reg vlan_init_q;
  reg [LQ_GROUP_W-1:0] group_sweep_q;
  reg group_init_q;

  wire vlan_op_go = vlan_pending_q && (phase_q == PHASE_VLAN_OP) && vlan_init_q;
  wire group_op_go = group_pending_q && (phase_q == PHASE_GROUP_OP) && group_init_q;
  wire group_lookup = b_valid_q && (phase_q == PHASE_GROUP);

  reg vlan_en;
  reg vlan_we;
  reg [LQ_VID_W-1:0] vlan_addr;
  reg [VLAN_W-1:0] vlan_wdata;
  wire [VLAN_W-1:0] vlan_rdata;
  reg group_en;
  reg group_we;
  reg [LQ_GROUP_W-1:0] group_addr;
  reg [LQ_PMASK_W-1:0] group_wdata;
  wire [LQ_PMASK_W-1:0] group_rdata;

  always @(*) begin
    vlan_en    = 1'b0;
    vlan_we    = 1'b0;
    vlan_addr  = a_record_q[LQ_PREC_VID_LSB+:LQ_PREC_VID_W];
    vlan_wdata = vlan_data_q;
    if (!vlan_init_q) begin
      vlan_en    = 1'b1;
      vlan_we    = 1'b1;
      vlan_addr  = vlan_sweep_q;
      vlan_wdata = {VLAN_W{1'b0}};
    end else if (issue) begin
      vlan_en = 1'b1;
    end else if (vlan_op_go) begin
      vlan_en   = 1'b1;
      vlan_we   = vlan_write_q;
      vlan_addr = vlan_addr_q;
    end
  end

  always @(*) begin
    group_en    = 1'b0;
    group_we    = 1'b0;
    group_addr  = da_data[11:4];
    group_wdata = group_data_q;
    if (!group_init_q) begin
      group_en    = 1'b1;
      group_we    = 1'b1;
      group_addr  = group_sweep_q;
      group_wdata = {LQ_PMASK_W{1'b0}};
    end else if (group_lookup) begin
      group_en = 1'b1;
    end else if (group_op_go) begin
      group_en   = 1'b1;
      group_we   = group_write_q;
      group_addr = group_addr_q;
    end
  end

  lq_ram_1p #(
      .DEPTH(LQ_NVLAN),
      .WIDTH(VLAN_W)
  ) u_vlan_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (vlan_en),
      .we   (vlan_we),
      .addr (vlan_addr),
      .wdata(vlan_wdata),
      .rdata(vlan_rdata)
  );

  lq_ram_1p #(
      .DEPTH(LQ_NGROUP),
      .WIDTH(LQ_PMASK_W)
  ) u_group_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (group_en),
      .we   (group_we),
      .addr (group_addr),
      .wdata(group_wdata),
      .rdata(group_rdata)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vlan_sweep_q  <= {LQ_VID_W{1'b0}};
      vlan_init_q   <= 1'b0;
      group_sweep_q <= {LQ_GROUP_W{1'b0}};
      group_init_q  <= 1'b0;
    end else begin
      if (!vlan_init_q) begin
        vlan_sweep_q <= vlan_sweep_q + 1'b1;
        vlan_init_q  <= (vlan_sweep_q == {LQ_VID_W{1'b1}});
      end
      if (!group_init_q) begin
        group_sweep_q <= group_sweep_q + 1'b1;
        group_init_q  <= (group_sweep_q == {LQ_GROUP_W{1'b1}});
      end
    end
  end

  // VLAN entry of the header in B, read in phase 0, held from phase 2
  reg [VLAN_W-1:0] vlan_entry_q;
  always @(posedge clk) begin
    if (b_valid_q && phase_q == PHASE_LOOKUP_SA) begin
      vlan_entry_q <= vlan_rdata;
    end
  end

  // ==========================================================================
  // Destination set, phase 0 of the next slot
  // ==========================================================================
  wire    [ LQ_PORT_W-1:0] src = b_record_q[LQ_PREC_PORT_LSB+:LQ_PREC_PORT_W];
  wire    [LQ_PMASK_W-1:0] src_bit = {{(LQ_PMASK_W - 1) {1'b0}}, 1'b1} << src;
  reg     [           2:0] src_cfg;
  integer                  src_index;
  always @(*) begin
    src_cfg = 3'd0;
    for (src_index = 0; src_index < LQ_NPORT; src_index = src_index + 1) begin
      if (src == src_index[LQ_PORT_W-1:0]) begin
        src_cfg = port_cfg_q[src_index];
      end
    end
  end
  wire [LQ_PMASK_W-1:0] members = vlan_entry_q[LQ_PMASK_W-1:0];
  wire [LQ_PMASK_W-1:0] untagged = vlan_entry_q[LQ_PMASK_W+:LQ_PMASK_W];
  // I/G bit: first address byte, bit 0
  wire                  da_group_addr = b_record_q[LQ_PREC_DA_LSB+40];
  wire                  sa_group_addr = b_record_q[LQ_PREC_SA_LSB+40];
  wire                  b_short = b_record_q[LQ_PREC_SHORT_BIT];
  wire [ LQ_DROP_W-1:0] in_drop = b_record_q[LQ_PREC_DROP_LSB+:LQ_PREC_DROP_W];
  wire [LQ_PMASK_W-1:0] unicast_bit = {{(LQ_PMASK_W - 1) {1'b0}}, 1'b1} << da_data[3:0];

  reg  [LQ_PMASK_W-1:0] lookup_mask;
  always @(*) begin
    if (!da_group_addr && da_hit && !da_data[DATA_GROUP_BIT]) begin
      lookup_mask = unicast_bit;
    end else if (da_group_addr && da_hit && da_data[DATA_GROUP_BIT]) begin
      lookup_mask = group_rdata;
    end else begin
      lookup_mask = members;
    end
  end

  wire [LQ_PMASK_W-1:0] direct_mask = b_record_q[LQ_PREC_DMASK_LSB+:LQ_PREC_DMASK_W];
  wire [LQ_PMASK_W-1:0] dest_mask = (b_direct ? direct_mask : (lookup_mask & members)) &
                                    fwd_ports & ~src_bit;
  wire ingress_refused = !b_direct && src_cfg[PORT_CONFIG_INGRESS] && !(|(members & src_bit));

  reg [LQ_DROP_W-1:0] drop;
  always @(*) begin
    if (in_drop != LQ_DROP_NONE) begin
      drop = in_drop;
    end else if (!src_cfg[PORT_CONFIG_FORWARD]) begin
      drop = LQ_DROP_PORT_OFF;
    end else if (ingress_refused) begin
      drop = LQ_DROP_VLAN;
    end else if (dest_mask == {LQ_PMASK_W{1'b0}}) begin
      drop = LQ_DROP_NO_DEST;
    end else begin
      drop = LQ_DROP_NONE;
    end
  end

  wire sa_stale = !sa_hit || (!sa_data[DATA_STATIC_BIT] && (sa_data[3:0] != src || !sa_data[DATA_AGE_BIT]));
  wire learn = !b_direct && !b_short && !sa_group_addr && ctrl_q[0] && src_cfg[PORT_CONFIG_LEARN] && sa_stale;

  reg [LQ_PREC_W-1:0] result;
  always @(*) begin
    result = b_record_q;
    result[LQ_PREC_DMASK_LSB+:LQ_PREC_DMASK_W] = (drop == LQ_DROP_NONE) ? dest_mask : {LQ_PMASK_W{1'b0}};
    result[LQ_PREC_UNTAG_LSB+:LQ_PREC_UNTAG_W] = untagged;
    result[LQ_PREC_LEARN_BIT] = learn;
    result[LQ_PREC_DROP_LSB+:LQ_PREC_DROP_W] = drop;
  end

  wire out_load = b_valid_q && (phase_q == PHASE_LOOKUP_DA);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= out_load;
    end
  end

  always @(posedge clk) begin
    if (out_load) begin
      out_rec <= result;
    end
  end

  // ==========================================================================
  // Register window
  // ==========================================================================
  localparam [11:0] PORT_FIRST = 12'h010;
  localparam [11:0] PORT_LAST = 12'h038;

  reg mact_ok_q;
  reg mact_fail_q;
  reg [12:0] mact_index_q;
  reg [2:0] mact_op_q;

  wire is_port = (rb_addr >= PORT_FIRST) && (rb_addr <= PORT_LAST) && (rb_addr[1:0] == 2'd0);
  wire [3:0] reg_port = rb_addr[5:2] - 4'd4;
  reg mapped;
  reg [31:0] read_value;

  reg [2:0] reg_cfg;
  integer reg_index;
  always @(*) begin
    reg_cfg = 3'd0;
    for (reg_index = 0; reg_index < LQ_NPORT; reg_index = reg_index + 1) begin
      if (reg_port == reg_index[3:0]) begin
        reg_cfg = port_cfg_q[reg_index];
      end
    end
  end

  always @(*) begin
    mapped     = 1'b1;
    read_value = 32'd0;
    if (is_port) begin
      read_value = {29'd0, reg_cfg};
    end else begin
      case (rb_addr)
        LQ_FWD_CTRL[11:0]: read_value = {30'd0, ctrl_q};
        LQ_FWD_AGE_STEP[11:0]: read_value = {8'd0, age_step_q};
        LQ_MACT_KEY0[11:0]: read_value = mact_key0_q;
        LQ_MACT_KEY1[11:0]: read_value = {4'd0, mact_key1_q};
        LQ_MACT_DATA[11:0]: read_value = {16'd0, mact_data_q};
        LQ_MACT_CMD[11:0]: read_value = 32'd0;
        LQ_MACT_STATUS[11:0]:
        read_value = {3'd0, mact_index_q, 13'd0, mact_fail_q, mact_ok_q, mact_busy || mact_done};
        LQ_VLAN_ADDR[11:0]: read_value = {20'd0, vlan_addr_q};
        LQ_VLAN_DATA[11:0]:
        read_value = {5'd0, vlan_data_q[LQ_PMASK_W+:LQ_PMASK_W], 5'd0, vlan_data_q[LQ_PMASK_W-1:0]};
        LQ_VLAN_CMD[11:0]: read_value = 32'd0;
        LQ_VLAN_STATUS[11:0]: read_value = {31'd0, vlan_pending_q || vlan_readback_q};
        LQ_GRP_ADDR[11:0]: read_value = {24'd0, group_addr_q};
        LQ_GRP_DATA[11:0]: read_value = {21'd0, group_data_q};
        LQ_GRP_CMD[11:0]: read_value = 32'd0;
        LQ_GRP_STATUS[11:0]: read_value = {31'd0, group_pending_q || group_readback_q};
        LQ_FWD_LEARNED[11:0]: read_value = count_learned;
        LQ_FWD_LEARN_FAIL[11:0]: read_value = count_learn_fail;
        LQ_FWD_ENTRIES[11:0]: read_value = count_entries;
        LQ_FWD_AGED[11:0]: read_value = count_aged;
        default: mapped = 1'b0;
      endcase
    end
  end

  wire wr = rb_req && rb_wr && mapped;

  assign mact_start = wr && (rb_addr == LQ_MACT_CMD[11:0]) && !mact_busy;

  integer cfg_port;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_q     <= CTRL_RESET;
      age_step_q <= STEP_RESET;
      for (cfg_port = 0; cfg_port < LQ_NPORT; cfg_port = cfg_port + 1) begin
        port_cfg_q[cfg_port] <= PORT_RESET;
      end
      mact_key0_q      <= 32'd0;
      mact_key1_q      <= 28'd0;
      mact_data_q      <= 16'd0;
      mact_ok_q        <= 1'b0;
      mact_fail_q      <= 1'b0;
      mact_index_q     <= 13'd0;
      mact_op_q        <= 3'd0;
      vlan_addr_q      <= 12'd0;
      vlan_data_q      <= {VLAN_W{1'b0}};
      vlan_pending_q   <= 1'b0;
      vlan_write_q     <= 1'b0;
      vlan_readback_q  <= 1'b0;
      group_addr_q     <= 8'd0;
      group_data_q     <= {LQ_PMASK_W{1'b0}};
      group_pending_q  <= 1'b0;
      group_write_q    <= 1'b0;
      group_readback_q <= 1'b0;
      rb_ack           <= 1'b0;
      rb_err           <= 1'b0;
      rb_rdata         <= 32'd0;
    end else begin
      rb_ack <= rb_req;
      if (rb_req) begin
        rb_err   <= !mapped;
        rb_rdata <= (mapped && !rb_wr) ? read_value : 32'd0;
      end

      // plain registers
      if (wr && is_port) begin
        port_cfg_q[reg_port] <= rb_wdata[2:0];
      end
      if (wr) begin
        case (rb_addr)
          LQ_FWD_CTRL[11:0]: ctrl_q <= rb_wdata[1:0];
          LQ_FWD_AGE_STEP[11:0]: age_step_q <= rb_wdata[23:0];
          LQ_MACT_KEY0[11:0]: mact_key0_q <= rb_wdata;
          LQ_MACT_KEY1[11:0]: mact_key1_q <= rb_wdata[27:0];
          LQ_MACT_DATA[11:0]: mact_data_q <= rb_wdata[15:0];
          LQ_VLAN_ADDR[11:0]: vlan_addr_q <= rb_wdata[11:0];
          LQ_VLAN_DATA[11:0]: vlan_data_q <= {rb_wdata[16+:LQ_PMASK_W], rb_wdata[LQ_PMASK_W-1:0]};
          LQ_GRP_ADDR[11:0]: group_addr_q <= rb_wdata[7:0];
          LQ_GRP_DATA[11:0]: group_data_q <= rb_wdata[LQ_PMASK_W-1:0];
          default: ;
        endcase
      end

      // MAC table operation
      if (mact_start) begin
        mact_ok_q   <= 1'b0;
        mact_fail_q <= 1'b0;
        mact_op_q   <= rb_wdata[2:0];
      end
      if (mact_done) begin
        mact_ok_q    <= mact_ok;
        mact_fail_q  <= mact_fail;
        mact_index_q <= mact_result_index;
        if (mact_ok && mact_op_q == LQ_TBL_OP_LOOKUP[2:0]) begin
          mact_data_q <= mact_result_data;
        end
        if (mact_op_q == LQ_TBL_OP_READ[2:0]) begin
          mact_key0_q <= mact_result_mac[31:0];
          mact_key1_q <= {mact_result_vid, mact_result_mac[47:32]};
          mact_data_q <= mact_result_data;
        end
      end

      // VLAN table operation
      if (wr && rb_addr == LQ_VLAN_CMD[11:0] && !vlan_pending_q && !vlan_readback_q) begin
        vlan_pending_q <= 1'b1;
        vlan_write_q   <= rb_wdata[0];
      end
      if (vlan_op_go) begin
        vlan_pending_q  <= 1'b0;
        vlan_readback_q <= !vlan_write_q;
      end
      if (vlan_readback_q) begin
        vlan_readback_q <= 1'b0;
        vlan_data_q     <= vlan_rdata;
      end

      // group mask operation
      if (wr && rb_addr == LQ_GRP_CMD[11:0] && !group_pending_q && !group_readback_q) begin
        group_pending_q <= 1'b1;
        group_write_q   <= rb_wdata[0];
      end
      if (group_op_go) begin
        group_pending_q  <= 1'b0;
        group_readback_q <= !group_write_q;
      end
      if (group_readback_q) begin
        group_readback_q <= 1'b0;
        group_data_q     <= group_rdata;
      end
    end
  end

  // ==========================================================================
  // Interrupts and initialization
  // ==========================================================================
  reg [LQ_IRQ_W-1:0] irq_bits;
  always @(*) begin
    irq_bits = {LQ_IRQ_W{1'b0}};
    irq_bits[LQ_IRQB_LEARN_FAIL] = learn_fail_event;
  end
  assign irq_evt   = irq_bits;
  assign init_done = mact_init_done && vlan_init_q && group_init_q;

endmodule
