// Estimator model on the scenes, against the scene's directions and, through
// the cell file, against the NumPy beamscan
module tb_aoa_model;
  import lh_aoa_dv_pkg::*;

  `include "aoa_scenes.svh"

  int errors = 0;
  string outdir = ".";
  string name = "aoa_model";

  function automatic void fail(string message);
    $display("ERROR: %s", message);
    errors++;
  endfunction

  // Refined directions of the targets against the scene, where the scene is clean
  function automatic void check_truth(string label, lh_aoa_scene scene, lh_aoa_model model);
    int checked = 0;
    foreach (model.cells[i]) begin
      real u;
      real v;
      if (!scene.has_target[i] || !model.cell_valid[i]) continue;
      u = real'(model.cells[i].u) / 32768.0;
      v = real'(model.cells[i].v) / 32768.0;
      checked++;
      if (alias_distance(u, scene.true_u[i]) > TRUTH_BOUND ||
          alias_distance(v, scene.true_v[i]) > TRUTH_BOUND)
        fail($sformatf("%s entry %0d: (u, v) = (%.4f, %.4f), target at (%.4f, %.4f)", label, i, u,
                       v, scene.true_u[i], scene.true_v[i]));
      if (model.cells[i].invisible != (scene.true_u[i] ** 2 + scene.true_v[i] ** 2 > 1.0) &&
          ((scene.true_u[i] ** 2 + scene.true_v[i] ** 2 - 1.0) ** 2) > 0.03 ** 2)
        fail($sformatf("%s entry %0d: INVISIBLE %0d for a target at (%.4f, %.4f)", label, i,
                       model.cells[i].invisible, scene.true_u[i], scene.true_v[i]));
    end
    $display("%s: %0d directions within %.3f of their targets", label, checked, TRUTH_BOUND);
    if (checked == 0) fail($sformatf("%s: no direction checked", label));
  endfunction

  // Corners of the spread scene, entries 8 on
  function automatic void check_corners(lh_aoa_model model);
    lh_aoa_cell_result_t empty = model.cells[8];
    lh_aoa_cell_result_t single_row = model.cells[9];
    if (empty.p != 0 || empty.q != 0 || empty.u != -32768 || empty.v != -32768 ||
        !empty.invisible || empty.power != 0)
      fail($sformatf("empty cell: p %0d q %0d u %0d v %0d invisible %0d power %h", empty.p,
                     empty.q, empty.u, empty.v, empty.invisible, empty.power));
    if (single_row.q != 0 || single_row.offset_v != 0)
      fail($sformatf("single-row cell: q %0d, v offset %0d, expected 0 and 0", single_row.q,
                     single_row.offset_v));
    if (alias_distance(real'(single_row.u) / 32768.0, 0.3) > TRUTH_BOUND)
      fail($sformatf("single-row cell: u %0d", single_row.u));
    if (model.cells[11].power != 32'h7F7F_FFFF)
      fail($sformatf("overflowing cell: power %h", model.cells[11].power));
    if (model.cells[12].power != 32'h0 || model.cells[12].s0 == 0)
      fail($sformatf("underflowing cell: power %h, S0 %0d", model.cells[12].power,
                     model.cells[12].s0));
  endfunction

  initial begin
    lh_aoa_scene scenes[3];
    lh_aoa_model model;
    int fd;

    void'($value$plusargs("outdir=%s", outdir));
    void'($value$plusargs("name=%s", name));
    fd = $fopen({outdir, "/", name, "_cells.txt"}, "w");
    if (fd == 0) $fatal(1, "cannot write the cell file");
    model = new();

    scenes[0] = grid_scene(0);
    scenes[1] = cal_scene(1, 256);
    scenes[2] = spread_scene(2);
    foreach (scenes[j]) begin
      model.run(scenes[j].job, scenes[j].image, scenes[j].image);
      if (model.final_header[3] != 32'h1)
        fail($sformatf("job %0d: flags %h, expected VALID only", j, model.final_header[3]));
      if (model.entries.size() != scenes[j].count)
        fail($sformatf("job %0d: %0d entries for %0d", j, model.entries.size(), scenes[j].count));
      dump_cells(fd, j, scenes[j], model);
      if (j == 0) check_truth("grid", scenes[j], model);
      if (j == 1) check_truth("calibrated", scenes[j], model);
      if (j == 2) check_corners(model);
    end
    $fclose(fd);

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end
endmodule
