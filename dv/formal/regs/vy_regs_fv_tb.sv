// Random AXI4-Lite traffic through the vy_regs formal harness, so that its
// properties also run as concurrent assertions in Verilator
module vy_regs_fv_tb;

  import vy_pkg::*;

  // verilator lint_off SYNCASYNCNET  // rst_n also disables the assertions, that use is not a flop

  localparam int unsigned Cycles = 200_000;
  localparam int unsigned BusyMax = 3;
  localparam int unsigned NumAddrs = 6;

  // Addresses that collide often: two entries, a degree, a profile's rows, GAMMA and
  // an unmapped word, which is never the shadow
  localparam logic [AxilAw-1:0] Addrs[NumAddrs] = '{
      16'h1484,
      16'h1404,
      16'h107C,
      16'h0120,
      16'h0014,
      16'h0034
  };

  logic                        clk;
  logic                        rst_n;
  logic                        awvalid;
  logic        [   AxilAw-1:0] awaddr;
  logic                        wvalid;
  logic        [   AxilDw-1:0] wdata;
  logic                        bready;
  logic                        arvalid;
  logic        [   AxilAw-1:0] araddr;
  logic                        rready;
  logic                        prof_rd_en;
  logic        [    ProfW-1:0] prof_rd_prof;
  logic        [     RowW-1:0] prof_rd_row;
  logic        [    EdgeW-1:0] prof_rd_edge;
  logic                        commit_done;
  logic                        job_create;
  logic        [    ProfW-1:0] job_create_prof;
  logic                        job_release;
  logic        [    ProfW-1:0] job_release_prof;
  logic        [NumEvents-1:0] events;
  logic        [   AxilAw-1:2] shadow_addr;
  int unsigned                 busy_run;
  logic                        committing;
  int unsigned                 live             [NumProfiles];
  int unsigned                 seed;

  vy_regs_fv #(
      .BusyMax(BusyMax)
  ) u_fv (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .s_axil_awvalid_i  (awvalid),
    .s_axil_awaddr_i   (awaddr),
    .s_axil_wvalid_i   (wvalid),
    .s_axil_wdata_i    (wdata),
    .s_axil_wstrb_i    (4'hF),
    .s_axil_bready_i   (bready),
    .s_axil_arvalid_i  (arvalid),
    .s_axil_araddr_i   (araddr),
    .s_axil_rready_i   (rready),
    .prof_rd_en_i      (prof_rd_en),
    .prof_rd_prof_i    (prof_rd_prof),
    .prof_rd_row_i     (prof_rd_row),
    .prof_rd_edge_i    (prof_rd_edge),
    .commit_done_i     (commit_done),
    .commit_err_i      (CommitOk),
    .commit_timing_i   ('0),
    .job_create_i      (job_create),
    .job_create_prof_i (job_create_prof),
    .job_release_i     (job_release),
    .job_release_prof_i(job_release_prof),
    .event_i           (events),
    .busy_i            (1'b0),
    .live_jobs_i       ('0),
    .shadow_addr_i     (shadow_addr)
  );

  function automatic logic chance(input int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic logic [AxilAw-1:0] pick_addr();
    return Addrs[$urandom%NumAddrs];
  endfunction

  // Inputs change after the clock edge, and a request is held until it is taken
  task automatic drive();
    logic aw_taken;
    logic w_taken;
    logic ar_taken;
    aw_taken = awvalid && u_fv.s_axil_awready;
    w_taken  = wvalid && u_fv.s_axil_wready;
    ar_taken = arvalid && u_fv.s_axil_arready;
    @(posedge clk);
    #0.1;
    if (!awvalid || aw_taken) begin
      awvalid = chance(30);
      awaddr  = pick_addr();
    end
    if (!wvalid || w_taken) begin
      wvalid = chance(30);
      wdata  = $urandom;
    end
    if (!arvalid || ar_taken) begin
      arvalid = chance(30);
      araddr  = pick_addr();
    end
    bready = chance(60);
    rready = chance(60);

    // Commit-engine reads in runs of at most BusyMax cycles
    prof_rd_en = (busy_run < BusyMax) && chance(busy_run == 0 ? 20 : 70);
    busy_run = prof_rd_en ? busy_run + 1 : 0;
    prof_rd_prof = ProfW'($urandom);
    prof_rd_row = RowW'($urandom);
    prof_rd_edge = EdgeW'($urandom % MaxDeg);

    // A commit ends some cycles after its request
    if (u_fv.commit_req) begin
      committing = 1'b1;
    end
    commit_done = committing && chance(5);
    if (commit_done) begin
      committing = 1'b0;
    end

    // Jobs are released only on profiles they were created on
    if (job_create) begin
      live[job_create_prof]++;
    end
    if (job_release) begin
      live[job_release_prof]--;
    end
    job_create = chance(5) && ((live[0] + live[1] + live[2] + live[3]) < NumTags);
    job_create_prof = ProfW'($urandom);
    job_release_prof = ProfW'($urandom);
    job_release = chance(5) && (live[job_release_prof] != 0);
    events = NumEvents'($urandom) & NumEvents'($urandom);
  endtask

  task automatic reset(input int unsigned cycles);
    #0.1;
    rst_n      = 1'b0;
    awvalid    = 1'b0;
    wvalid     = 1'b0;
    arvalid    = 1'b0;
    prof_rd_en = 1'b0;
    busy_run   = 0;
    repeat (cycles) @(posedge clk);
    #0.1;
    rst_n = 1'b1;
  endtask

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    shadow_addr = Addrs[seed%(NumAddrs-1)][AxilAw-1:2];
    busy_run = 0;
    committing = 1'b0;
    live = '{default: 0};
    {bready, rready, prof_rd_en, commit_done, job_create, job_release, events} = '0;
    {awaddr, wdata, araddr, prof_rd_prof, prof_rd_row, prof_rd_edge} = '0;
    {job_create_prof, job_release_prof} = '0;
    reset(2);
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      if (chance(1) && (($urandom % 100) == 0)) begin
        reset(2);
        committing = 1'b0;
        live = '{default: 0};
        {job_create, job_release, commit_done} = '0;
      end
      drive();
    end
    $display("vy_regs_fv_tb: %0d cycles, shadow 0x%04h, done", Cycles, {shadow_addr, 2'b00});
    $finish;
  end

endmodule
