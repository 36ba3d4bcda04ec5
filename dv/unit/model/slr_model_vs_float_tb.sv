// Reference model frames of the accuracy cases

module slr_model_vs_float_tb;

  import slr_ref_types_pkg::*;
  import slr_ref_pkg::*;
  import slr_ref_scene_pkg::load_memory;
  import slr_ref_scene_pkg::load_scene;

  localparam int WATCHDOG_CYCLES = 100000;

  logic clk = 0;
  int cycles = 0;
  int errors = 0;

  always #5 clk = ~clk;

  // stop a run that hangs
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycles);
      $finish;
    end
  end

  function automatic void fail(string message);
    errors++;
    $display("  ERROR %s", message);
  endfunction

  initial begin
    string case_dir;
    string case_list;
    string dump_prefix;
    string name;
    int list_fd;
    int cases;

    if (!$value$plusargs("case_dir=%s", case_dir)) case_dir = "dv/tests/cases";
    if (!$value$plusargs("case_list=%s", case_list)) case_list = "warp.list";
    if (!$value$plusargs("dump_prefix=%s", dump_prefix)) dump_prefix = "build/sim/model_vs_float";

    list_fd = $fopen({case_dir, "/", case_list}, "r");
    if (list_fd == 0) begin
      $display("TEST FAILED: no case list %s/%s", case_dir, case_list);
      $finish;
    end

    cases = 0;
    while ($fgets(name, list_fd) != 0) begin
      ref_eye_t cfg;
      int unsigned pix[];
      bit prot[];
      int words;
      int layers;
      string dump_path;

      // skip comments and blank lines, drop the newline
      if (name.len() < 2 || name.substr(0, 0) == "#") continue;
      void'($sscanf(name, "%s", name));

      @(posedge clk);
      slr_tb_mem_pkg::clear();
      words = load_memory({case_dir, "/", name, ".mem"});
      layers = load_scene({case_dir, "/", name, ".scene"}, cfg);
      if (words == 0 || layers == 0) fail({name, ": empty memory image or scene"});

      render_eye(cfg, pix, prot);
      if (pix.size() != cfg.width * cfg.height) fail({name, ": frame size"});

      dump_path = {dump_prefix, ".", name, ".hex"};
      void'(slr_ref_scene_pkg::write_frame(dump_path, pix));
      $display("case %s: %0d words, %0d layers, %0dx%0d frame", name, words, layers, cfg.width,
               cfg.height);
      $display("float_case %s/%s.scene %s", case_dir, name, dump_path);
      cases++;
    end
    $fclose(list_fd);

    if (cases == 0) fail("case list is empty");
    errors += slr_ref_scene_pkg::errors;
    $display("%0d cases rendered, %0d errors", cases, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
