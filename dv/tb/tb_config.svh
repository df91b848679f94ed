// =============================================================================
// tb_config.svh : testbench plusargs
// =============================================================================
class tb_config;

  static string       scene_dir      = ".";
  static int unsigned seed           = 1;
  static longint      watchdog       = 2000000;

  // Memory
  static int unsigned mem_lat        = 200;
  static int unsigned mem_bp         = 10;
  static bit          mem_reorder    = 1'b0;
  static bit          mem_interleave = 1'b0;
  static bit          mem_fill_zero  = 1'b0;
  static bit          list_order     = 1'b0;
  static int          err_class      = -1;
  static int unsigned err_nth        = 1;
  static int unsigned err_resp       = 2;
  static int          err_beat       = -1;

  // Shader
  static int unsigned shader_min     = 1;
  static int unsigned shader_max     = 400;
  static bit          shader_newest  = 1'b0;
  static int unsigned shader_bp      = 10;
  static bit          shade_alpha    = 1'b1;
  static bit          shade_discard  = 1'b0;

  // Geometry source
  static int unsigned geom_ahead     = 2;
  static int unsigned geom_gap       = 10;
  static int unsigned geom_next      = 0;
  static int unsigned geom_records   = 128;
  static int unsigned geom_retries   = 0;

  // Aimed response
  static int          hold_class     = -1;
  static int unsigned hold_nth       = 1;
  static int unsigned aim_beat       = 0;
  static int unsigned aim_delay      = 0;
  static int unsigned hold_quads     = 0;

  static bit          loaded         = 1'b0;

  // Every model calls this first, so the order of initial blocks is free
  static function void load();
    string text;
    int    value;

    if (loaded) return;
    loaded = 1'b1;

    void'($value$plusargs("SCENE_DIR=%s", scene_dir));
    if ($value$plusargs("SEED=%d", value)) seed = value;
    if ($value$plusargs("WATCHDOG=%d", value)) watchdog = value;

    if ($value$plusargs("MEM_LAT=%d", value)) mem_lat = value;
    if ($value$plusargs("MEM_BP=%d", value)) mem_bp = value;
    if ($value$plusargs("MEM_REORDER=%d", value)) mem_reorder = (value != 0);
    if ($value$plusargs("MEM_INTERLEAVE=%d", value)) mem_interleave = (value != 0);
    if ($value$plusargs("LIST_ORDER=%d", value)) list_order = (value != 0);
    if ($value$plusargs("MEM_FILL=%s", text)) begin
      if (text == "zero") mem_fill_zero = 1'b1;
      else if (text == "hash") mem_fill_zero = 1'b0;
      else tb_error($sformatf("MEM_FILL=%s is neither zero nor hash", text));
    end
    if ($value$plusargs("ERR_CLASS=%d", value)) err_class = value;
    if ($value$plusargs("ERR_NTH=%d", value)) err_nth = value;
    if ($value$plusargs("ERR_RESP=%d", value)) err_resp = value;
    if ($value$plusargs("ERR_BEAT=%d", value)) err_beat = value;

    if ($value$plusargs("SHADER_MIN=%d", value)) shader_min = value;
    if ($value$plusargs("SHADER_MAX=%d", value)) shader_max = value;
    if ($value$plusargs("SHADER_ORDER=%s", text)) begin
      if (text == "newest") shader_newest = 1'b1;
      else if (text == "random") shader_newest = 1'b0;
      else tb_error($sformatf("SHADER_ORDER=%s is neither random nor newest", text));
    end
    if ($value$plusargs("SHADER_BP=%d", value)) shader_bp = value;
    if ($value$plusargs("SHADE_ALPHA=%d", value)) shade_alpha = (value != 0);
    if ($value$plusargs("SHADE_DISCARD=%d", value)) shade_discard = (value != 0);

    if ($value$plusargs("GEOM_AHEAD=%d", value)) geom_ahead = value;
    if ($value$plusargs("GEOM_GAP=%d", value)) geom_gap = value;
    if ($value$plusargs("GEOM_NEXT=%d", value)) geom_next = value;
    if ($value$plusargs("GEOM_RECORDS=%d", value)) geom_records = value;
    if ($value$plusargs("GEOM_RETRIES=%d", value)) geom_retries = value;

    if ($value$plusargs("HOLD_CLASS=%d", value)) hold_class = value;
    if ($value$plusargs("HOLD_NTH=%d", value)) hold_nth = value;
    if ($value$plusargs("AIM_BEAT=%d", value)) aim_beat = value;
    if ($value$plusargs("AIM_DELAY=%d", value)) aim_delay = value;
    if ($value$plusargs("HOLD_QUADS=%d", value)) hold_quads = value;

    // Range checks
    if (mem_bp > 100 || shader_bp > 100 || geom_gap > 100)
      tb_error("backpressure percentages must be 0 to 100");
    if (shader_min < 1 || shader_max < shader_min)
      tb_error($sformatf("SHADER_MIN=%0d SHADER_MAX=%0d is not a range", shader_min,
                                 shader_max));
    if (err_class >= 0 && (err_resp < 2 || err_resp > 3 || err_nth < 1))
      tb_error("ERR_RESP must be 2 or 3 and ERR_NTH at least 1");
    if (err_beat >= 0 && err_class < 0) tb_error("ERR_BEAT needs ERR_CLASS");
    if (hold_class >= 0 && (hold_class > 6 || hold_nth < 1 || aim_beat < 1))
      tb_error("HOLD_CLASS needs a class of 0 to 6, HOLD_NTH and AIM_BEAT of at least 1");
    if (hold_quads > 0 && hold_class < 0) tb_error("HOLD_QUADS needs HOLD_CLASS");
    if (geom_records < 1 || geom_records > 128) tb_error("GEOM_RECORDS must be 1 to 128");
  endfunction

  static function void print();
    $display("tb_config: scene %s seed %0d watchdog %0d", scene_dir, seed, watchdog);
    $display("tb_config: memory latency %0d backpressure %0d%% reorder %0d interleave %0d fill %s",
             mem_lat, mem_bp, mem_reorder, mem_interleave, mem_fill_zero ? "zero" : "hash");
    $display("tb_config: shader latency %0d to %0d order %s ready low %0d%% alpha %0d discard %0d",
             shader_min, shader_max, shader_newest ? "newest" : "random", shader_bp, shade_alpha,
             shade_discard);
    $display("tb_config: geometry ahead %0d pages, next pass %0d pages, %0d records a page, gaps %0d%%",
             geom_ahead, geom_next, geom_records, geom_gap);
    if (err_class >= 0)
      $display("tb_config: burst %0d of class %0d gets response %0d%s", err_nth, err_class, err_resp,
               err_beat >= 0 ? $sformatf(" on read beat %0d alone", err_beat) : "");
    if (hold_class >= 0)
      $display("tb_config: response of burst %0d of class %0d held to %0d clocks after beat %0d",
               hold_nth, hold_class, aim_delay, aim_beat);
    if (hold_quads > 0)
      $display("tb_config: at least %0d quads issued while the response is held", hold_quads);
  endfunction

endclass
