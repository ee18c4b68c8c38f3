// Testbench of vy_sched_commit against the model's commit checks, stalls and timing.
module tb_commit;
  import vy_pkg::*;

  localparam int unsigned StallW = 8;
  localparam int unsigned EntWords = NumProfiles * MaxRows * MaxDeg;
  localparam int unsigned EntAw = $clog2(EntWords);
  localparam int unsigned ColAw = $clog2(NumProfiles * NumCols);
  localparam int unsigned CommitBound = 20000;
  localparam int unsigned MaxReports = 20;

  logic                                                   clk_i = 1'b0;
  logic                                                   rst_ni;
  logic         [NumProfiles-1:0][RowCntW-1:0]            prof_rows_i;
  logic         [NumProfiles-1:0][MaxRows-1:0][EdgeW-1:0] prof_deg_i;
  logic                                                   prof_rd_en_o;
  logic         [      ProfW-1:0]                         prof_rd_prof_o;
  logic         [       RowW-1:0]                         prof_rd_row_o;
  logic         [      EdgeW-1:0]                         prof_rd_edge_o;
  prof_entry_t                                            prof_rd_data_i;
  logic                                                   commit_req_i;
  logic         [      ProfW-1:0]                         commit_prof_i;
  logic                                                   commit_done_o;
  commit_err_e                                            commit_err_o;
  prof_timing_t                                           commit_timing_o;
  logic                                                   ent_we_o;
  logic         [      EntAw-1:0]                         ent_waddr_o;
  prof_entry_t                                            ent_wdata_o;
  logic                                                   ent_wfirst_o;
  logic                                                   ent_wlast_o;
  logic         [    MaxRows-1:0]                         col_we_o;
  logic         [      ColAw-1:0]                         col_waddr_o;
  logic                                                   col_wvalid_o;
  logic         [       IdxW-1:0]                         col_wshift_o;
  gf_t                                                    col_wcoef_o;
  logic                                                   row_we_o;
  logic         [      ProfW-1:0]                         row_wprof_o;
  logic         [    RowCntW-1:0]                         row_wrows_o;
  logic         [    MaxRows-1:0][EdgeW-1:0]              row_wdeg_o;
  logic         [    MaxRows-1:0][StallW-1:0]             row_wstall_o;

  vy_sched_commit dut (.*);

  always #5 clk_i = ~clk_i;

  // Expected profile, read from the vector file
  typedef struct {
    int slot;
    int rows;
    int code;
    int t_iter;
    int t_fixed;
    int deg[MaxRows];
    int stall[MaxRows];
    prof_entry_t entry[MaxRows][MaxDeg];
    bit used[MaxRows][MaxDeg];
    bit first[MaxRows][MaxDeg];
    bit last[MaxRows][MaxDeg];
  } profile_t;

  profile_t    profiles[$];
  prof_entry_t table_q[NumProfiles][MaxRows][MaxDeg];
  string       test_name;
  string       vector_path;
  int unsigned errors = 0;
  int unsigned checked = 0;

  function automatic void error(string text);
    errors++;
    if (errors <= MaxReports) $display("ERROR %s", text);
  endfunction

  task automatic load_vectors();
    int fd;
    int count;
    string line;
    profile_t p;
    int have = 0;
    fd = $fopen(vector_path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", vector_path);
    while ($fgets(line, fd)) begin
      string kind;
      int r, e, col, shift, coef, used;
      string first, last;
      if (line.len() < 2 || line[1] != " ") continue;
      kind = line.substr(0, 0);
      line = line.substr(2, line.len() - 1);
      case (kind)
        "P": begin
          if (have) profiles.push_back(p);
          p = '{default: 0};
          have = 1;
          void'($sscanf(line, "%d %d %d %d %d", p.slot, p.rows, p.code, p.t_iter, p.t_fixed));
        end
        "D": void'($sscanf(line, "%d %d %d %d %d %d %d %d", p.deg[0], p.deg[1], p.deg[2],
                           p.deg[3], p.deg[4], p.deg[5], p.deg[6], p.deg[7]));
        "S": void'($sscanf(line, "%d %d %d %d %d %d %d %d", p.stall[0], p.stall[1], p.stall[2],
                           p.stall[3], p.stall[4], p.stall[5], p.stall[6], p.stall[7]));
        "E": begin
          void'($sscanf(line, "%d %d %d %d %d %d %s %s", r, e, col, shift, coef, used, first,
                        last));
          p.entry[r][e] = '{coef: gf_t'(coef), shift: IdxW'(shift), col: ColW'(col)};
          p.used[r][e] = used != 0;
          p.first[r][e] = first == "1";
          p.last[r][e] = last == "1";
        end
        default: ;
      endcase
    end
    if (have) profiles.push_back(p);
    $fclose(fd);
    if (profiles.size() == 0) $fatal(1, "%s holds no profile", vector_path);
  endtask

  // Raw profile table, read data one cycle after the address
  always_ff @(posedge clk_i) begin
    if (prof_rd_en_o) prof_rd_data_i <= table_q[prof_rd_prof_o][prof_rd_row_o][prof_rd_edge_o];
    else prof_rd_data_i <= prof_entry_t'($urandom);
  end

  // Derived-table writes of the current commit
  int  ent_writes;
  bit  ent_seen     [MaxRows][MaxDeg];
  bit  ent_first    [MaxRows][MaxDeg];
  bit  ent_last     [MaxRows][MaxDeg];
  int  row_writes;
  logic [MaxRows-1:0][StallW-1:0] got_stall;
  logic [MaxRows-1:0][EdgeW-1:0] got_deg;
  logic [RowCntW-1:0] got_rows;
  logic [ProfW-1:0] got_prof;
  int  current_slot;

  always @(posedge clk_i) begin
    if (rst_ni && ent_we_o) begin
      automatic int word = int'(ent_waddr_o);
      automatic int slot = word / (MaxRows * MaxDeg);
      automatic int r = (word / MaxDeg) % MaxRows;
      automatic int e = word % MaxDeg;
      ent_writes++;
      if (slot != current_slot)
        error($sformatf("%s: entry write to profile %0d, committing %0d", test_name, slot,
                        current_slot));
      else if (ent_seen[r][e])
        error($sformatf("%s: entry (%0d, %0d) written twice", test_name, r, e));
      else begin
        ent_seen[r][e] = 1'b1;
        ent_first[r][e] = ent_wfirst_o;
        ent_last[r][e] = ent_wlast_o;
      end
    end
    if (rst_ni && row_we_o) begin
      row_writes++;
      got_stall = row_wstall_o;
      got_deg = row_wdeg_o;
      got_rows = row_wrows_o;
      got_prof = row_wprof_o;
    end
  end

  task automatic commit_one(int index, profile_t p);
    int unsigned cycles = 0;
    string where = $sformatf("%s profile %0d (slot %0d, %0d rows)", test_name, index, p.slot,
                             p.rows);

    // Other slots keep random shapes and entries
    for (int s = 0; s < NumProfiles; s++) begin
      for (int r = 0; r < MaxRows; r++) begin
        for (int e = 0; e < MaxDeg; e++) table_q[s][r][e] = prof_entry_t'($urandom);
        prof_deg_i[s][r] = EdgeW'($urandom);
      end
      prof_rows_i[s] = RowCntW'($urandom);
    end
    for (int r = 0; r < MaxRows; r++) begin
      for (int e = 0; e < MaxDeg; e++) table_q[p.slot][r][e] = p.entry[r][e];
      prof_deg_i[p.slot][r] = EdgeW'(p.deg[r]);
    end
    prof_rows_i[p.slot] = RowCntW'(p.rows);

    ent_writes = 0;
    row_writes = 0;
    ent_seen = '{default: 0};
    current_slot = p.slot;

    @(negedge clk_i);
    commit_req_i  = 1'b1;
    commit_prof_i = ProfW'(p.slot);
    @(negedge clk_i);
    commit_req_i  = 1'b0;
    commit_prof_i = ProfW'($urandom);

    while (!commit_done_o) begin
      @(negedge clk_i);
      cycles++;
      if (cycles > CommitBound) begin
        error($sformatf("%s: no commit result after %0d cycles", where, CommitBound));
        return;
      end
    end

    // The row table write shares the result cycle, let the monitor see it
    @(negedge clk_i);
    checked++;
    if (int'(commit_err_o) != p.code)
      error($sformatf("%s: error code %0d, expected %0d", where, int'(commit_err_o), p.code));
    if (p.code != 0) begin
      if (commit_timing_o != '0) error($sformatf("%s: timing 0x%08h after an error", where,
                                                 commit_timing_o));
      if (row_writes != 0) error($sformatf("%s: row table written after an error", where));
      return;
    end

    if (int'(commit_timing_o.t_iter) != p.t_iter || int'(commit_timing_o.t_fixed) != p.t_fixed)
      error($sformatf("%s: T_iter %0d and fixed part %0d, expected %0d and %0d", where,
                      commit_timing_o.t_iter, commit_timing_o.t_fixed, p.t_iter, p.t_fixed));
    if (row_writes != 1) error($sformatf("%s: %0d row table writes", where, row_writes));
    else begin
      if (int'(got_prof) != p.slot || int'(got_rows) != p.rows)
        error($sformatf("%s: row table of slot %0d with %0d rows", where, got_prof, got_rows));
      for (int r = 0; r < p.rows; r++) begin
        if (int'(got_stall[r]) != p.stall[r])
          error($sformatf("%s: stall of row %0d is %0d, expected %0d", where, r, got_stall[r],
                          p.stall[r]));
        if (int'(got_deg[r]) != p.deg[r])
          error($sformatf("%s: degree of row %0d is %0d, expected %0d", where, r, got_deg[r],
                          p.deg[r]));
      end
    end
    for (int r = 0; r < MaxRows; r++) begin
      for (int e = 0; e < MaxDeg; e++) begin
        if (p.used[r][e] != ent_seen[r][e])
          error($sformatf("%s: entry (%0d, %0d) %s", where, r, e,
                          p.used[r][e] ? "not written" : "written"));
        else if (p.used[r][e] && (ent_first[r][e] != p.first[r][e] || ent_last[r][e] != p.last[r][e]))
          error($sformatf("%s: entry (%0d, %0d) first/last touch %0d%0d, expected %0d%0d", where,
                          r, e, ent_first[r][e], ent_last[r][e], p.first[r][e], p.last[r][e]));
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("vectors=%s", vector_path)) $fatal(1, "+vectors=FILE is required");
    if (!$value$plusargs("test=%s", test_name)) test_name = "commit";
    load_vectors();
    commit_req_i = 1'b0;
    commit_prof_i = '0;
    prof_rows_i = '0;
    prof_deg_i = '0;
    rst_ni = 1'b0;
    repeat (5) @(negedge clk_i);
    rst_ni = 1'b1;
    repeat (2) @(negedge clk_i);

    foreach (profiles[i]) begin
      commit_one(i, profiles[i]);
      repeat (int'($urandom_range(1, 4))) @(negedge clk_i);
    end

    if (errors == 0 && checked == profiles.size())
      $display("RESULT %s PASS %0d commits checked", test_name, checked);
    else $display("RESULT %s FAIL %0d errors, %0d of %0d commits checked", test_name, errors,
                  checked, profiles.size());
    $finish;
  end

endmodule
