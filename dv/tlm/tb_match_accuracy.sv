// Match accuracy of the model's records on a generated frame sequence
module tb_match_accuracy;
  import bs_tlm_pkg::*;

  import "DPI-C" function string bs_tlm_getenv(input string name);

  int errors = 0;

  function automatic string build_dir(string name);
    string root = bs_tlm_getenv("BS_BUILD");
    if (root == "") root = "build/tests";
    return {root, "/tlm/", name};
  endfunction

  function automatic void read_frame(string path, int width, int height, ref byte unsigned pix[]);
    int fd, value, count;
    pix = new[width * height];
    fd  = $fopen({path, ".hex"}, "r");
    if (fd == 0) begin
      $display("TEST FAILED: cannot open %s.hex", path);
      $fatal(1);
    end
    foreach (pix[i]) begin
      count = $fscanf(fd, "%h", value);
      if (count != 1) begin
        $display("TEST FAILED: %s.hex ends at pixel %0d", path, i);
        $fatal(1);
      end
      pix[i] = 8'(value);
    end
    $fclose(fd);
  endfunction

  task automatic run(string name);
    string kind = "texture", targets = "all";
    int width = 320, height = 240, frames = 4, seed = 1, upright = 0;
    real rotate = 3.0, scale = 0.03, shift = 4.0, noise = 0.0;
    longint th = 65536;
    int radius = 16, bucket_shift = 5, visit_max = 128, sign = 1, ratio = 164;
    int min_queries = 300;
    string dir, cmd;
    byte unsigned pix[];
    bs_tlm model = new(0);
    bs_tlm_cfg cfg = new();
    bs_tlm_point pts[$];
    int fd, rc, index;

    void'($value$plusargs("kind=%s", kind));
    void'($value$plusargs("width=%d", width));
    void'($value$plusargs("height=%d", height));
    void'($value$plusargs("frames=%d", frames));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("upright=%d", upright));
    void'($value$plusargs("rotate=%f", rotate));
    void'($value$plusargs("scale=%f", scale));
    void'($value$plusargs("shift=%f", shift));
    void'($value$plusargs("noise=%f", noise));
    void'($value$plusargs("th=%d", th));
    void'($value$plusargs("radius=%d", radius));
    void'($value$plusargs("bucket_shift=%d", bucket_shift));
    void'($value$plusargs("visit_max=%d", visit_max));
    void'($value$plusargs("sign=%d", sign));
    void'($value$plusargs("ratio=%d", ratio));
    void'($value$plusargs("min_queries=%d", min_queries));
    void'($value$plusargs("targets=%s", targets));
    dir = build_dir(name);

    cmd = $sformatf(
        {
          "python3 dv/model/gen_sequence.py --kind %s --width %0d --height %0d --frames %0d",
          " --seed %0d --rotate %f --scale %f --shift %f --noise %f --out %s"
        },
        kind,
        width,
        height,
        frames,
        seed,
        rotate,
        scale,
        shift,
        noise,
        dir
    );
    rc = $system(cmd);
    if (rc != 0) begin
      $display("TEST FAILED: sequence generator returned %0d", rc);
      $fatal(1);
    end

    // Caps off and the threshold held, so that every candidate has its record
    cfg.width   = width;
    cfg.height  = height;
    cfg.upright = upright;
    cfg.min_pts = 0;
    cfg.max_pts = 65535;
    cfg.th_init = th;
    cfg.th_min  = th;
    cfg.th_max  = th;
    model.set_cfg(cfg);
    for (int k = 0; k < frames; k++) begin
      read_frame($sformatf("%s/frame%0d", dir, k), width, height, pix);
      model.run_frame(pix, width, height, pts);
    end

    // Ring order is the model's candidate order
    fd = $fopen({dir, "/records.txt"}, "w");
    index = 0;
    foreach (pts[i]) begin
      string line = "";
      if (pts[i].capped) continue;
      foreach (pts[i].rec[b]) line = {line, $sformatf("%02x", pts[i].rec[b])};
      $fdisplay(fd, "%0d %0d %s", pts[i].stream, index, line);
      index++;
    end
    $fclose(fd);
    $display("model records: %0d in %0d frames", index, frames);

    rc = $system(
        $sformatf(
            {
              "python3 dv/model/match_float.py --records %s/records.txt --manifest %s/manifest.txt",
              " --radius %0d --bucket-shift %0d --visit-max %0d --sign %0d --ratio %0d",
              " --min-queries %0d --targets %s"
            },
            dir,
            dir,
            radius,
            bucket_shift,
            visit_max,
            sign,
            ratio,
            min_queries,
            targets
        )
    );
    if (rc != 0) begin
      $display("ERROR match_float.py returned %0d", rc);
      errors++;
    end
  endtask

  initial begin
    static string name = "tlm_match";
    void'($value$plusargs("name=%s", name));
    run(name);
    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
