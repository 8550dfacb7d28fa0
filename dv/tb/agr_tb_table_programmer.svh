class agr_tb_table_programmer;

  localparam int unsigned NumPairs = 2048;

  agr_tb_apb_manager apb;
  string name;
  int unsigned node;
  agr_node_t dim_last;
  agr_tb_random random;
  bit read_back = 1'b1;
  int unsigned extra_read_back = 16;
  int unsigned mismatches;
  int unsigned drain_flags_seen;

  function new(agr_tb_apb_manager apb, string name, int unsigned node, agr_node_t dim_last);
    this.apb = apb;
    this.name = name;
    this.node = node;
    this.dim_last = dim_last;
    random = new({name, ".tables"});
  endfunction

  // every pair holding a node of the programmed torus and a few others drawn at random
  function void read_back_pairs(ref int unsigned pairs[$]);
    pairs.delete();
    for (int unsigned pair = 0; pair < NumPairs; pair++) begin
      if (in_torus(2 * pair) || in_torus(2 * pair + 1)) pairs.push_back(pair);
    end
    for (int i = 0; i < extra_read_back; i++) pairs.push_back(random.range(0, NumPairs - 1));
  endfunction

  function bit in_torus(int unsigned id);
    agr_node_t coord = NodeWidth'(id);
    return coord.x <= dim_last.x && coord.y <= dim_last.y && coord.z <= dim_last.z;
  endfunction

  // the model returns the TABLE_DATA word of a pair, drain and parity included
  function logic [31:0] model_pair(int unsigned epoch, int unsigned pair, int base);
    return 32'(agr_model_entry_pair(int'(epoch), int'(node), int'(pair), base));
  endfunction

  // a BEGIN the model refuses must be refused by the hardware, and the table is then not written
  static function string outcome(bit accepted);
    return accepted ? "accepted" : "refused";
  endfunction

  task start(int unsigned epoch, output bit accepted);
    logic [31:0] status;
    accepted = agr_model_node_begin(int'(node), int'(epoch)) == 0;
    apb.write(RegTableCtrl, 32'h1 | (32'(epoch) << 8));
    apb.read(RegTableStatus, status);
    if (status[17] == accepted) begin
      fail_at_cycle($sformatf(
                    "%s: begin of epoch %0d %s, model %s",

                    name,
                    epoch,
                    outcome(
                        !status[17]
                    ),
                    accepted ? string'("accepts") : string'("refuses")
                    ));
    end
  endtask

  task begin_table(int unsigned epoch, output logic [NumTorusPorts-1:0] dirs);
    int base = agr_model_node_active(int'(node));
    int unsigned pairs[$];
    int unsigned apb_idle = apb.max_idle;
    bit accepted;
    dirs = NumTorusPorts'(agr_model_up_dirs(int'(epoch), int'(node)));
    start(epoch, accepted);
    if (!accepted) return;
    apb.write(RegTableDirs, 32'(dirs));

    // drain and parity bits are ignored on writes, so they carry noise
    apb.max_idle = 0;
    for (int unsigned pair = 0; pair < NumPairs; pair++) begin
      logic [31:0] data = model_pair(epoch, pair, base);
      data[9:8]   = 2'(random.word());
      data[25:24] = 2'(random.word());
      apb.write(RegTableData, data);
    end
    apb.max_idle = apb_idle;

    if (read_back) begin
      read_back_pairs(pairs);
      check_table(epoch, base, pairs);
    end
    $display("[%0d] %s: table of epoch %0d written, %0d pairs read back, %0d drain flags so far",
             current_cycle, name, epoch, read_back ? pairs.size() : 0, drain_flags_seen);
    apb.read_expect(RegTableDirs, 32'(dirs));
  endtask

  // drain flags and parity come back computed by the hardware and must equal the model's
  task check_table(int unsigned epoch, int base, const ref int unsigned pairs[$]);
    foreach (pairs[i]) begin
      logic [31:0] expected = model_pair(epoch, pairs[i], base);
      logic [31:0] data;
      apb.write(RegTableAddr, 32'(pairs[i]));
      apb.read(RegTableData, data);
      drain_flags_seen += data[8] + data[24];
      if (data !== expected) begin
        mismatches++;
        fail_at_cycle($sformatf(
                      "%s: table pair %0d of epoch %0d reads 0x%08h, model 0x%08h",

                      name,
                      pairs[i],
                      epoch,
                      data,
                      expected
                      ));
      end
    end
  endtask

  task finish_table(int unsigned epoch);
    void'(agr_model_node_finish(int'(node)));
    apb.write(RegTableCtrl, 32'h2);
    apb.read_expect(RegTableStatus, (32'd2 << 8) | (32'(epoch & 3) << 12), 32'h0000_3300);
  endtask

  task load(int unsigned epoch);
    logic [NumTorusPorts-1:0] dirs;
    begin_table(epoch, dirs);
    finish_table(epoch);
  endtask

  // returns whether the hardware took the commit, and checks that against the model
  task commit(int unsigned epoch, output bit accepted);
    logic [31:0] status;
    int model_result = agr_model_node_commit(int'(node), int'(epoch));
    int active = agr_model_node_active(int'(node));
    apb.write(RegCommit, 32'(epoch));
    apb.read(RegTableStatus, status);
    accepted = !status[16];
    $display("[%0d] %s: commit of epoch %0d %s", current_cycle, name, epoch, outcome(accepted));
    if (accepted != (model_result == 0)) begin
      fail_at_cycle($sformatf(
                    "%s: commit of epoch %0d %s, model %s",

                    name,
                    epoch,
                    outcome(
                        accepted
                    ),
                    model_result == 0 ? string'("accepts") : string'("refuses")
                    ));
    end
    if (active >= 0) begin
      logic [31:0] expected = 32'h1 | (32'(active & 3) << 4) | (32'(agr_model_up_dirs(
          active, int'(node)
      )) << 24);
      if ((status & 32'h3F00_0031) !== expected) begin
        fail_at_cycle(
            $sformatf(
            "%s: table status 0x%08h after commit, expected active 0x%08h", name, status, expected
            ));
      end
    end
  endtask

endclass
