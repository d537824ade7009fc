// ============================================================================
// lq_axis_bfm.svh : AXI4-Stream host port source and sink
// ============================================================================

// ============================================================================
// Source
// ============================================================================
// Byte 0 of the frame goes in tdata[7:0]. tuser is meaningful on the first
// beat only, so later beats carry random tuser to catch a sink that reads it.
class lq_axis_source;
  string             name;
  virtual lq_axis_if vif;
  int                gap_percent      = 20;
  int                max_gap          = 3;
  bit                user_noise       = 1;
  int                frame_count;
  lq_frame           frames      [$];
  lq_random          draw;

  function new(string name, virtual lq_axis_if vif);
    this.name = name;
    this.vif  = vif;
  endfunction

  task reset();
    vif.tvalid <= 1'b0;
    vif.tdata  <= '0;
    vif.tkeep  <= '0;
    vif.tlast  <= 1'b0;
    vif.tuser  <= '0;
  endtask

  task send(lq_frame frame);
    int beats = (frame.data.size() + 7) / 8;
    for (int beat = 0; beat < beats; beat++) begin
      bit [63:0] data = 64'(lq_random::word(draw)) << 32 | 64'(lq_random::word(draw));
      bit [ 7:0] keep = 8'h00;
      if (lq_random::pick(draw, 0, 99) < gap_percent) begin
        vif.tvalid <= 1'b0;
        repeat (lq_random::pick(draw, 1, max_gap)) @(posedge vif.clk);
      end
      for (int lane = 0; lane < 8; lane++) begin
        if (beat * 8 + lane < frame.data.size()) begin
          data[8*lane+:8] = frame.data[beat*8+lane];
          keep[lane]      = 1'b1;
        end
      end
      vif.tdata  <= data;
      vif.tkeep  <= keep;
      vif.tlast  <= beat == beats - 1;
      vif.tuser  <= beat == 0 ? frame.tuser : (user_noise ? {lq_random::word(draw), lq_random::word(draw)} : 64'h0);
      vif.tvalid <= 1'b1;
      do @(posedge vif.clk); while (vif.tready !== 1'b1);
      if (beat == 0) frame.start_time = $realtime;
    end
    vif.tvalid <= 1'b0;
    frame.end_time = $realtime;
    frame.index    = frame_count++;
    frames.push_back(frame);
  endtask
endclass

// ============================================================================
// Sink
// ============================================================================
// tready is high on ready_percent of the clocks. The sink also checks that a
// stalled beat holds still and that tkeep is contiguous and full before tlast.
class lq_axis_sink;
  string              name;
  virtual lq_axis_if  vif;
  int                 ready_percent     = 70;
  int                 frame_count;
  lq_frame            frames       [$];
  mailbox #(lq_frame) observer;
  lq_random           draw;

  function new(string name, virtual lq_axis_if vif);
    this.name = name;
    this.vif  = vif;
  endfunction

  task run();
    bit             stalled;
    bit      [63:0] held_data;
    bit      [ 7:0] held_keep;
    bit             held_last;
    bit      [63:0] held_user;
    lq_frame        frame;
    vif.tready <= 1'b0;
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n !== 1'b1) begin
        stalled = 0;
        frame   = null;
        vif.tready <= 1'b0;
        continue;
      end

      // stalled beat must hold
      if (stalled) begin
        if (vif.tvalid !== 1'b1) lq_tb_log::error(name, "tvalid dropped before tready");
        else if (vif.tdata !== held_data || vif.tkeep !== held_keep || vif.tlast !== held_last
                 || (frame == null && vif.tuser !== held_user))
          lq_tb_log::error(name, "beat changed while stalled");
      end
      if ($isunknown(vif.tvalid)) lq_tb_log::error(name, "tvalid unknown");
      stalled   = vif.tvalid === 1'b1 && vif.tready !== 1'b1;
      held_data = vif.tdata;
      held_keep = vif.tkeep;
      held_last = vif.tlast;
      held_user = vif.tuser;

      // accepted beat
      if (vif.tvalid === 1'b1 && vif.tready === 1'b1) begin
        if (frame == null) begin
          frame            = new($sformatf("%s.%0d", name, frame_count));
          frame.tuser      = vif.tuser;
          frame.start_time = $realtime;
        end
        if (vif.tkeep == 8'h00 || (vif.tkeep & (vif.tkeep + 8'h01)) != 8'h00)
          lq_tb_log::error(name, $sformatf("tkeep 0x%02x not contiguous from bit 0", vif.tkeep));
        if (vif.tlast !== 1'b1 && vif.tkeep !== 8'hFF)
          lq_tb_log::error(name, $sformatf("tkeep 0x%02x before tlast", vif.tkeep));
        for (int lane = 0; lane < 8; lane++)
        if (vif.tkeep[lane]) frame.data.push_back(vif.tdata[8*lane+:8]);
        if (vif.tlast === 1'b1) begin
          frame.end_time = $realtime;
          frame.index    = frame_count++;
          frame.port     = 10;
          frames.push_back(frame);
          if (observer != null) void'(observer.try_put(frame));
          frame = null;
        end
      end

      vif.tready <= lq_random::pick(draw, 0, 99) < ready_percent;
    end
  endtask
endclass
