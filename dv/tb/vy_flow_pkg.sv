// Shared state of the constrained-random job-flow cases: plan, knobs and port trace.
package vy_flow_pkg;
  import vy_tb_pkg::*;

  bit flow_mode = 0;
  int trace_fd = 0;

  // Knobs of flow.txt, "KNOB name value"
  int knob[string];

  // Jobs of flow.txt in arrival order, "JOB tag slot last_step" and the pages.txt index
  // of every page: one at step 0, three at step 1 and seven at step 2, -1 where absent.
  // An optional last field cuts the step-0 page to that many beats.
  typedef struct {
    int tag;
    int slot;
    int last_step;
    int pages[11];
    int first_beats;
  } flow_job_t;

  flow_job_t jobs[$];

  // Timed actions of flow.txt, "AT cycle action args..."
  typedef struct {
    longint due;
    line_t  tokens;
  } flow_action_t;

  flow_action_t actions[$];

  // Cycle in which the block takes each accepted input beat from its input register,
  // by the cycle in which the port accepted it
  longint beat_taken[longint];

  function automatic longint taken_cycle(longint accepted);
    return beat_taken.exists(accepted) ? beat_taken[accepted] : -1;
  endfunction

  // Register values as the block takes them. A write accepted in cycle a executes in
  // a + 1, and the register holds the new value from a + 2, the cycle of its BVALID.
  localparam longint RegisterTakes = 2;

  typedef struct {
    longint from;
    logic [31:0]  data;
  } reg_value_t;

  reg_value_t reg_history[int][$];

  function automatic void reg_clear();
    reg_history.delete();
  endfunction

  function automatic void reg_written(int addr, logic [31:0] data, longint accepted);
    reg_value_t value;
    value.from = accepted + RegisterTakes;
    value.data = data;
    reg_history[addr].push_back(value);
  endfunction

  // Value of a register in a cycle, or its reset value before the first write
  function automatic logic [31:0] reg_at(int addr, longint at, logic [31:0] reset_value);
    logic [31:0] data = reset_value;
    if (!reg_history.exists(addr)) return data;
    foreach (reg_history[addr][i])
    if (reg_history[addr][i].from <= at) data = reg_history[addr][i].data;
    return data;
  endfunction

  function automatic int first_page(int step);
    return step == 0 ? 0 : step == 1 ? 1 : 4;
  endfunction

  function automatic int page_count(int step);
    return step == 0 ? 1 : step == 1 ? 3 : 7;
  endfunction

  function automatic int get_knob(string name, int fallback);
    return knob.exists(name) ? knob[name] : fallback;
  endfunction

  function automatic void load_plan();
    line_t lines[$];
    if (load_lines("flow.txt", lines) < 0) $fatal(1, "cannot open %s/flow.txt", vector_dir);
    foreach (lines[i]) begin
      string kind = lines[i][0];
      if (kind == "KNOB") begin
        knob[lines[i][1]] = int'(to_num(lines[i][2]));
      end else if (kind == "JOB") begin
        flow_job_t job;
        if (lines[i].size() != 15 && lines[i].size() != 16)
          $fatal(1, "flow.txt line %0d: JOB needs 14 or 15 fields", i + 1);
        job.tag = int'(to_num(lines[i][1]));
        job.slot = int'(to_num(lines[i][2]));
        job.last_step = int'(to_num(lines[i][3]));
        for (int k = 0; k < 11; k++)
        job.pages[k] = lines[i][4+k] == "-1" ? -1 : int'(to_num(lines[i][4+k]));
        job.first_beats = lines[i].size() == 16 ? int'(to_num(lines[i][15])) : vy_pkg::BeatsPerPage;
        if (job.first_beats < 1 || job.first_beats > vy_pkg::BeatsPerPage)
          $fatal(1, "flow.txt line %0d: step-0 page of %0d beats", i + 1, job.first_beats);
        jobs.push_back(job);
      end else if (kind == "AT") begin
        flow_action_t action;
        action.due = longint'(to_num(lines[i][1]));
        action.tokens = lines[i];
        void'(action.tokens.pop_front());
        void'(action.tokens.pop_front());
        actions.push_back(action);
      end else begin
        $fatal(1, "flow.txt line %0d: unknown line '%s'", i + 1, kind);
      end
    end
  endfunction

  function automatic void open_trace();
    string path;
    if (!$value$plusargs("trace=%s", path)) path = {vector_dir, "/trace.txt"};
    trace_fd = $fopen(path, "w");
    if (trace_fd == 0) $fatal(1, "cannot write %s", path);
  endfunction

  function automatic void note(string text);
    if (trace_fd != 0) $fdisplay(trace_fd, "%s", text);
  endfunction

  function automatic void close_trace();
    if (trace_fd != 0) $fclose(trace_fd);
    trace_fd = 0;
  endfunction

endpackage
