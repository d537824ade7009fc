// ============================================================================
// lq_tb_pkg.sv : testbench classes, PHY and host bus models
// ============================================================================
`timescale 1ns / 1fs

package lq_tb_pkg;

  // ==========================================================================
  // Foreign functions
  // ==========================================================================
  import "DPI-C" function int unsigned lq_crc32_byte(
    input int unsigned  crc,
    input byte unsigned data
  );
  import "DPI-C" function int lq_pcap_open(input string path);
  import "DPI-C" function void lq_pcap_byte(
    input int handle,
    input byte unsigned data
  );
  import "DPI-C" function void lq_pcap_commit(
    input int handle,
    input longint unsigned time_ns
  );
  import "DPI-C" function void lq_pcap_close(input int handle);
  import "DPI-C" function int lq_regs_load(input string path);
  import "DPI-C" function int lq_regs_eval(
    input  string  text,
    output longint value
  );
  import "DPI-C" function string lq_regs_error();
  import "DPI-C" function string lq_regs_path();

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam byte unsigned PREAMBLE_BYTE = 8'h55;
  localparam byte unsigned SFD_BYTE = 8'hD5;
  localparam byte unsigned XGMII_IDLE = 8'h07;
  localparam byte unsigned XGMII_START = 8'hFB;
  localparam byte unsigned XGMII_END = 8'hFD;
  localparam byte unsigned XGMII_ERROR = 8'hFE;
  localparam realtime XGMII_LANE_NS = 0.8;

  localparam int START_LANE0 = 0;
  localparam int START_LANE4 = 1;
  localparam int START_DIC = 2;
  localparam int START_RANDOM = 3;

  localparam bit [1:0] AXI_OKAY = 2'b00;
  localparam bit [1:0] AXI_SLVERR = 2'b10;

  `include "lq_tb_log.svh"
  `include "lq_random.svh"
  `include "lq_frame.svh"
  `include "lq_case_file.svh"
  `include "lq_regs.svh"
  `include "lq_pcap_writer.svh"
  `include "lq_phy_base.svh"
  `include "lq_gmii_phy.svh"
  `include "lq_xgmii_phy.svh"
  `include "lq_axil_master.svh"
  `include "lq_axis_bfm.svh"
  `include "lq_time_model.svh"

endpackage
