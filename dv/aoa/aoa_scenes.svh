// Scenes shared by the model test and the top-level tests of the estimator

localparam longint unsigned CHAN_REGION = 64'h10_0000_0000;
localparam longint unsigned LIST_REGION = 64'h00_8000_0000;
localparam longint unsigned RESULT_REGION = 64'h00_9000_0000;
localparam real TRUTH_BOUND = 0.01;

// Memory regions of job slot k, so that jobs of one test do not overlap
function automatic lh_aoa_scene new_scene(int slot, int m = 128);
  lh_aoa_job job = new();
  lh_aoa_scene scene = new(job, LIST_REGION + slot * 64'h10_0000,
                           CHAN_REGION + slot * 64'h1000_0000,
                           RESULT_REGION + slot * 64'h10_0000 + 64'h40 * (slot % 3));
  scene.m = m;
  return scene;
endfunction

// Single targets over the whole grid: every grid point, the points between,
// the aliased edges u, v = +-1, the edge of the visible region and beyond
function automatic lh_aoa_scene grid_scene(int slot);
  lh_aoa_scene scene = new_scene(slot, 256);
  real edge_u[8] = '{0.97, -0.97, 0.2, -0.2, 0.7, -0.69, 0.99, 0.05};
  real edge_v[8] = '{0.2, -0.2, 0.97, -0.97, 0.7, 0.71, 0.0, -0.995};
  for (int p = 0; p < 16; p++) begin
    for (int q = 0; q < 16; q++) begin
      scene.add_target(-1.0 + p / 8.0, -1.0 + q / 8.0);
    end
  end
  for (int i = 0; i < 16; i++) begin
    scene.add_target(-1.0 + i / 8.0 + 1.0 / 16.0, 1.0 - i / 8.0 - 1.0 / 32.0);
  end
  scene.add_target(1.0, 0.0);
  scene.add_target(-1.0, 0.0);
  scene.add_target(0.0, 1.0);
  scene.add_target(1.0, -1.0);
  scene.add_target(0.999, 0.3);
  scene.add_target(-0.999, -0.3);
  foreach (edge_u[i]) scene.add_target(edge_u[i], edge_v[i]);
  scene.add_target(0.9, 0.9);
  scene.add_target(-0.95, 0.8);
  for (int i = 0; i < 24; i++) begin
    scene.add_target(real'($urandom_range(1999, 0)) / 1000.0 - 1.0,
                     real'($urandom_range(1999, 0)) / 1000.0 - 1.0);
  end
  scene.write_headers();
  return scene;
endfunction

// Random targets through a permuted element map and a calibration
function automatic lh_aoa_scene cal_scene(int slot, int entries);
  lh_aoa_scene scene = new_scene(slot, 512);
  scene.shuffle_elements();
  scene.random_calibration();

  // Rows of one source wrap at the top of the address space
  scene.job.row_base[3] = 64'hFF_FFFF_F000;
  scene.source_shift = '{0, 1, 2, 1};
  scene.base_exp = 3;
  scene.range_start = 12;
  for (int i = 0; i < entries; i++) begin
    scene.add_target(real'($urandom_range(1999, 0)) / 1000.0 - 1.0,
                     real'($urandom_range(1999, 0)) / 1000.0 - 1.0);
  end
  scene.write_headers();
  return scene;
endfunction

// Exponents far apart across the elements, and the corners of the numerics:
// empty cells, a single array row, binary32 overflow and underflow
function automatic lh_aoa_scene spread_scene(int slot);
  lh_aoa_scene scene = new_scene(slot, 128);
  scene.source_shift = '{0, 5, 11, 17};
  for (int e = 0; e < 16; e++) scene.elem_shift[e] = $urandom_range(3, 0);
  scene.amplitude = 2000.0;
  for (int i = 0; i < 8; i++) begin
    scene.base_exp = -20 + 10 * i;
    scene.add_target(real'($urandom_range(1999, 0)) / 1000.0 - 1.0,
                     real'($urandom_range(1999, 0)) / 1000.0 - 1.0);
  end
  scene.source_shift = '{0, 0, 0, 0};
  scene.elem_shift = '{default: 0};
  scene.noise_sigma = 0.0;
  scene.add_target(0.3, -0.4, 0.0);
  scene.add_target(0.3, -0.4, 500.0, 4'b0001);
  scene.add_target(-0.6, 0.1, 500.0, 4'b0110);
  scene.base_exp = 120;
  scene.add_target(0.1, 0.2, 1500.0);
  scene.base_exp = -128;
  scene.add_target(0.1, 0.2, 1500.0);
  scene.base_exp = -70;
  scene.add_target(-0.3, 0.25, 3.0);
  scene.write_headers();
  return scene;
endfunction

// Distance on the circle of aliased directions, period 2
function automatic real alias_distance(real a, real b);
  real d = a - b;
  while (d > 1.0) d -= 2.0;
  while (d < -1.0) d += 2.0;
  return (d < 0.0) ? -d : d;
endfunction

// One line per cell with its elements, calibration and the model's result
function automatic void dump_cells(int fd, int job_index, lh_aoa_scene scene, lh_aoa_model model);
  foreach (model.cells[i]) begin
    lh_aoa_cell_result_t r = model.cells[i];
    if (!model.cell_valid[i]) continue;
    $fwrite(fd, "cell %0d %0d %0d", job_index, i, scene.job.cal_en);
    for (int e = 0; e < 16; e++) $fwrite(fd, " %0d %0d %0d", r.cell_i[e], r.cell_q[e], r.cell_e[e]);
    for (int e = 0; e < 16; e++) $fwrite(fd, " %0d %0d", scene.job.cal_re[e], scene.job.cal_im[e]);
    $fwrite(fd, " %0d %0d %0d %0d %0d %0d\n", r.p, r.q, r.u, r.v, r.power, r.exponent);
  end
endfunction
