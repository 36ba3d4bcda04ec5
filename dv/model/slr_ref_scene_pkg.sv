// Accuracy case files

package slr_ref_scene_pkg;

  import slr_ref_types_pkg::*;
  import slr_ref_pkg::*;

  int errors = 0;

  function automatic void report_error(string message);
    errors++;
    $display("  ERROR %s", message);
  endfunction

  // load "@address" and word lines into the testbench memory
  function automatic int load_memory(string path);
    int fd;
    int words;
    string line;
    longint unsigned address;
    int unsigned word;

    fd = $fopen(path, "r");
    if (fd == 0) begin
      report_error({"cannot open ", path});
      return 0;
    end
    words = 0;
    address = 0;
    while ($fgets(line, fd) != 0) begin
      if (line.len() < 2 || line.substr(0, 0) == "#") continue;
      if (line.substr(0, 0) == "@") begin
        if ($sscanf(line.substr(1, line.len() - 1), "%h", address) != 1) begin
          report_error({"bad address line: ", line});
        end
      end else if ($sscanf(line, "%h", word) == 1) begin
        slr_tb_mem_pkg::write32(address, word);
        address += 4;
        words++;
      end else begin
        report_error({"bad word line: ", line});
      end
    end
    $fclose(fd);
    return words;
  endfunction

  // read a scene file into an eye configuration
  function automatic int load_scene(string path, output ref_eye_t cfg);
    int fd;
    int layers;
    string line;
    string key;
    int l;
    int count;

    cfg = default_eye(16, 16);
    layers = 0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      report_error({"cannot open ", path});
      return 0;
    end

    while ($fgets(line, fd) != 0) begin
      if (line.len() < 2 || line.substr(0, 0) == "#") continue;
      void'($sscanf(line, "%s", key));
      case (key)
        "frame": count = $sscanf(line, "frame %d %d", cfg.width, cfg.height) - 2;
        "bg": count = $sscanf(line, "bg %h", cfg.bg) - 1;
        "w_thresh": count = $sscanf(line, "w_thresh %h", cfg.w_thresh) - 1;
        "sharpen": begin
          int enable;
          count = $sscanf(line, "sharpen %d %d %d %d %d %d %d %d %d %d %d", enable,
                          cfg.sharp_k[0], cfg.sharp_k[1], cfg.sharp_k[2], cfg.sharp_k[3],
                          cfg.sharp_k[4], cfg.sharp_k[5], cfg.sharp_k[6], cfg.sharp_k[7],
                          cfg.sharp_k[8], cfg.sharp_shift) - 11;
          cfg.sharp_en = enable[0];
        end
        "yuv": begin
          int site_x;
          int site_y;
          count = $sscanf(line, "yuv %d %d %d %d %d %d %d %d %d %d %d %d %d", cfg.yuv_m[0],
                          cfg.yuv_m[1], cfg.yuv_m[2], cfg.yuv_m[3], cfg.yuv_m[4], cfg.yuv_m[5],
                          cfg.yuv_m[6], cfg.yuv_m[7], cfg.yuv_m[8], cfg.yuv_y_offset,
                          cfg.yuv_c_offset, site_x, site_y) - 13;
          cfg.site_x = site_x[0];
          cfg.site_y = site_y[0];
        end
        "ctx": begin
          int c;
          int halted;
          int unsigned fill;
          int secure;
          count = $sscanf(line, "ctx %d %d %h %d", c, halted, fill, secure) - 4;
          cfg.ctx_halted[c&7] = halted[0];
          cfg.ctx_fill[c&7] = fill;
          cfg.ctx_secure[c&7] = secure[0];
        end
        "layer": begin
          int owner_valid;
          int enable;
          int mesh_mode;
          int protect;
          ref_layer_t layer;
          layer = default_layer();
          count = $sscanf(line, "layer %d %d %d %d %d %d %d %h %h %h %d %d %d %h %d %d %d %d", l,
                          owner_valid, layer.owner_ctx, enable, layer.fmt, mesh_mode, protect,
                          layer.base, layer.chroma_base, layer.mesh_base, layer.pitch,
                          layer.width, layer.height, layer.border, layer.x0, layer.y0, layer.x1,
                          layer.y1) - 18;
          layer.owner_valid = owner_valid[0];
          layer.enable = enable[0];
          layer.mesh_mode = mesh_mode[0];
          layer.protect = protect[0];
          layer.h = cfg.layer[l&3].h;
          cfg.layer[l&3] = layer;
          layers++;
        end
        "h": begin
          int h[9];
          count = $sscanf(line, "h %d %h %h %h %h %h %h %h %h %h", l, h[0], h[1], h[2], h[3],
                          h[4], h[5], h[6], h[7], h[8]) - 10;
          cfg.layer[l&3].h = h;
        end
        default: count = -1;
      endcase
      if (count != 0) report_error({"unparsed scene line: ", line});
    end
    $fclose(fd);
    return layers;
  endfunction

  // one hex pixel word per line, raster order
  function automatic bit write_frame(string path, int unsigned pix[]);
    int fd;
    fd = $fopen(path, "w");
    if (fd == 0) begin
      report_error({"cannot write ", path});
      return 0;
    end
    foreach (pix[p]) $fdisplay(fd, "%08x", pix[p]);
    $fclose(fd);
    return 1;
  endfunction

  // write an eye configuration as a scene file that load_scene and the float model read
  function automatic bit write_scene(string path, ref_eye_t cfg);
    int fd;
    fd = $fopen(path, "w");
    if (fd == 0) begin
      report_error({"cannot write ", path});
      return 0;
    end
    $fdisplay(fd, "frame %0d %0d", cfg.width, cfg.height);
    $fdisplay(fd, "bg %08x", cfg.bg);
    $fdisplay(fd, "w_thresh %08x", cfg.w_thresh);
    $fdisplay(fd, "sharpen %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", cfg.sharp_en,
              byte'(cfg.sharp_k[0]), byte'(cfg.sharp_k[1]), byte'(cfg.sharp_k[2]),
              byte'(cfg.sharp_k[3]), byte'(cfg.sharp_k[4]), byte'(cfg.sharp_k[5]),
              byte'(cfg.sharp_k[6]), byte'(cfg.sharp_k[7]), byte'(cfg.sharp_k[8]),
              cfg.sharp_shift & 15);
    $fdisplay(fd, "yuv %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
              shortint'(cfg.yuv_m[0]), shortint'(cfg.yuv_m[1]), shortint'(cfg.yuv_m[2]),
              shortint'(cfg.yuv_m[3]), shortint'(cfg.yuv_m[4]), shortint'(cfg.yuv_m[5]),
              shortint'(cfg.yuv_m[6]), shortint'(cfg.yuv_m[7]), shortint'(cfg.yuv_m[8]),
              cfg.yuv_y_offset, cfg.yuv_c_offset, cfg.site_x, cfg.site_y);
    for (int c = 0; c < 8; c++) begin
      $fdisplay(fd, "ctx %0d %0d %08x %0d", c, cfg.ctx_halted[c], cfg.ctx_fill[c],
                cfg.ctx_secure[c]);
    end
    for (int l = 0; l < 4; l++) begin
      ref_layer_t layer;
      layer = cfg.layer[l];
      $fdisplay(fd, "layer %0d %0d %0d %0d %0d %0d %0d %010x %010x %010x %0d %0d %0d %08x %0d %0d %0d %0d",
                l, layer.owner_valid, layer.owner_ctx, layer.enable, layer.fmt, layer.mesh_mode,
                layer.protect, layer.base, layer.chroma_base, layer.mesh_base, layer.pitch,
                layer.width, layer.height, layer.border, layer.x0, layer.y0, layer.x1, layer.y1);
      $fdisplay(fd, "h %0d %08x %08x %08x %08x %08x %08x %08x %08x %08x", l, layer.h[0],
                layer.h[1], layer.h[2], layer.h[3], layer.h[4], layer.h[5], layer.h[6],
                layer.h[7], layer.h[8]);
    end
    $fclose(fd);
    return 1;
  endfunction

  // write the planes and meshes of every enabled layer as a memory image
  function automatic bit write_memory(string path, ref_eye_t cfg);
    int fd;
    fd = $fopen(path, "w");
    if (fd == 0) begin
      report_error({"cannot write ", path});
      return 0;
    end
    for (int l = 0; l < 4; l++) begin
      ref_layer_t layer;
      longint unsigned spans[3][2];
      int count;
      layer = cfg.layer[l];
      if (!layer.owner_valid || !layer.enable) continue;
      count = 0;
      spans[count] = '{layer.base, longint'(layer.pitch) * layer.height};
      count++;
      if (layer.fmt == FMT_YUV420) begin
        spans[count] = '{layer.chroma_base, longint'(layer.pitch) * ((layer.height + 1) / 2)};
        count++;
      end
      if (layer.mesh_mode) begin
        spans[count] = '{layer.mesh_base,
                         longint'(cfg.width / 16 + 1) * (cfg.height / 16 + 1) * 32};
        count++;
      end
      for (int k = 0; k < count; k++) begin
        $fdisplay(fd, "@%010x", spans[k][0]);
        for (longint unsigned offset = 0; offset < spans[k][1]; offset += 4) begin
          $fdisplay(fd, "%08x", slr_tb_mem_pkg::read32(spans[k][0] + offset));
        end
      end
    end
    $fclose(fd);
    return 1;
  endfunction

endpackage
