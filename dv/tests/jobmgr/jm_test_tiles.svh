// jm_test_tiles.svh: test jm_tiles, tile generation (included in the testbench top).
// Function: directed job shapes, one after the other on ring 0 with every model ready most of
//   the time: 4 x 4 64-QAM G 12 with a y run; NT 2 NR 3 G 1 with y read per vector and H_STRIDE
//   0; G 4096 with fewer vectors than G (one TILE_H, then TILE_Y tiles); G 5 (a TILE_Y tile of
//   one vector per group); G 4 and G 6 with the job ending on a group boundary and inside a
//   TILE_Y tile; Y_STRIDE 0; strides of 2^32 - 4 so that addresses pass bit 32; bases near
//   2^40 so that H, y and LLR addresses wrap; NT 1 NR 1 with the largest constellation; the
//   capture flag; CTRL.LLR_INV changed between jobs. Then random legal jobs on every ring at
//   once with random back-pressure from every model, so that engines, slots, record entries
//   and the tile-order FIFO are contended. The scoreboard checks every tile command (kind,
//   vectors, first vector, LLR address and bytes, group and job end, parameters, element
//   count, engine and record entry of TILE_Y tiles) and every tile fetch (H address of the
//   group, y address per vector or per run, byte count, slot element) against jm_tiles and
//   jm_fetches, and the completion of every job.

task automatic tiles_one(int r, jm_job_t j, string what);
  submit(r, j);
  wait_empty(r, 20000 + 40 * j.v, what);
endtask

task automatic test_tiles();
  jm_job_t j;
  int unsigned top_mod;
  top_mod = MOD_MAX_I;
  for (int r = 0; r < NUM_RINGS; r++) ring_setup(r, rand_ring_base(), 2 + ($urandom % 8), 1);
  // 4 x 4, y run, several groups of three tiles.
  j = jm_legal(4, 4, (top_mod >= 2) ? 2 : top_mod, 1 + ($urandom % K_MAX), 12, 50);
  j.y_stride = 16;
  j.h_stride = 64;
  j.flags = 32'h3;
  tiles_one(0, j, "4x4 G 12 y run");
  // y per vector, H_STRIDE 0, a group per vector.
  j = jm_legal(2, 3, 0, 1, 1, 7);
  j.y_stride = 20;
  j.h_stride = 0;
  tiles_one(0, j, "2x3 G 1");
  // One group of 4096 subcarriers, job shorter than the group.
  j = jm_legal(3, 4, 1, K_MAX, 4096, 10);
  j.y_stride = 16;
  tiles_one(0, j, "G 4096 V 10");
  // G 5: TILE_H of four and TILE_Y of one per group, partial last group.
  j = jm_legal(2, 2, 1, 2, 5, 23);
  tiles_one(0, j, "G 5 V 23");
  // Exact groups of four, and G 6 ending inside a TILE_Y tile.
  j = jm_legal(1, 2, 0, 1, 4, 8);
  tiles_one(0, j, "G 4 V 8");
  j = jm_legal(4, 4, 0, 3, 6, 16);
  tiles_one(0, j, "G 6 V 16");
  // All vectors read one y.
  j = jm_legal(2, 4, 0, 1, 4, 9);
  j.y_stride = 0;
  tiles_one(0, j, "Y_STRIDE 0");
  // Strides of 2^32 - 4: addresses carry past bit 31.
  j = jm_legal(2, 2, 0, 1, 2, 9);
  j.y_stride = 32'hFFFF_FFFC;
  j.h_stride = 32'hFFFF_FFFC;
  tiles_one(0, j, "strides 2^32-4");
  // Bases near 2^40: H, y and LLR addresses wrap modulo 2^40.
  j = jm_legal(4, 4, top_mod, 1, 3, 14);
  j.h_base = 40'hFF_FFFF_FF00;
  j.h_stride = 32'h40;
  j.y_base = 40'hFF_FFFF_FFC0;
  j.y_stride = 16;
  j.llr_base = 40'hFF_FFFF_FFF1;
  tiles_one(0, j, "addresses wrap");
  // NT 1 NR 1, largest constellation, y run of 4 bytes, capture flag.
  j = jm_legal(1, 1, top_mod, K_MAX, 3, 11);
  j.y_stride = 4;
  j.flags = 32'h7;
  tiles_one(0, j, "1x1 capture");
  // LLR_INV sampled per job: change it between jobs.
  @(negedge clk);
  llr_inv = !llr_inv;
  j = jm_legal(2, 2, 0, 1, 8, 13);
  tiles_one(0, j, "LLR_INV changed");
  @(negedge clk);
  llr_inv = !llr_inv;
  tiles_one(0, j, "LLR_INV changed back");
  wait_quiet(5000, "directed shapes");

  // Random jobs on every ring at once, with back-pressure.
  rd_ready_pct = 60;
  tb_cmd_pct = 50;
  st_pct = 50;
  for (int round = 0; round < 6; round++) begin
    for (int r = 0; r < NUM_RINGS; r++) begin
      int unsigned n;
      n = 1 + ($urandom % (ring_cfg[r].size - 1));
      for (int i = 0; i < n; i++) begin
        j = rand_job(20);
        j.flags = $urandom & 32'h7;
        void'(put_job(r, j));
      end
      doorbell(r);
    end
    for (int r = 0; r < NUM_RINGS; r++) wait_empty(r, 40000, "random jobs");
    wait_quiet(5000, "random jobs");
  end
endtask
