// ============================================================================
// lq_regs.svh : register offsets by name from the C header
// ============================================================================

class lq_regs;
  static bit loaded;

  // +lq_regs_h=PATH overrides the search for sw/lq_regs.h.
  static function void load(string path = "");
    int count;
    void'($value$plusargs("lq_regs_h=%s", path));
    count  = lq_regs_load(path);
    loaded = 1;
    if (count < 0)
      lq_tb_log::error("lq_regs", {"register header not loaded: ", path, " ", lq_regs_error()});
  endfunction

  // Evaluates a C expression over the header, for example "LQ_MAC_PORT(3) + LQ_MAC_CTRL".
  static function longint get(string expression);
    longint value;
    if (!loaded) load();
    if (lq_regs_eval(expression, value) == 0) begin
      lq_tb_log::error("lq_regs", {expression, ": ", lq_regs_error()});
      return -1;
    end
    return value;
  endfunction
endclass
