// Commits of RAMP_STEP at and one under its bound 32 x (RAMP_HEADROOM + 1 + B)
// for every tolerance, commits that change only CAP_TOL_SHIFT under a step
// that is legal at some tolerances and not at others, and the order of code 8
// against codes 5 and 9.
typedef struct {
  int unsigned headroom;
  int unsigned shift;
  int unsigned step;
} step_case_t;

// Lowest legal step, with B the largest reclaim charge of one core above the
// headroom, in sixteenths
function automatic int unsigned step_bound(input int unsigned headroom, input int unsigned shift);
  int unsigned band;
  case (shift)
    0, 1:    band = 1 << (3 - shift);
    2:       band = 3;
    3, 4:    band = 2;
    default: band = 1;
  endcase
  return 32 * (headroom + 1 + band);
endfunction

function automatic step_case_t step_case(input int unsigned headroom, input int unsigned shift,
                                         input int unsigned step);
  step_case_t entry;
  entry.headroom = headroom;
  entry.shift = shift;
  entry.step = step;
  return entry;
endfunction

int unsigned step_commits = 0;
int unsigned step_accepted = 0;
int unsigned step_rejected = 0;

// Commits the shadow set and checks the verdict and COMMIT_STATUS against
// an expected code, 0 for an accepted commit
task automatic step_commit(input string label, input int unsigned expected);
  bit          accepted;
  logic [31:0] status;

  commit_config(1'b1, accepted);
  reg_read(REG_COMMIT_STATUS, status);
  step_commits++;
  $display("STEP %s %s: COMMIT_STATUS 0x%08h, expected code %0d", test_name, label, status,
           expected);
  if (expected == 0) begin
    step_accepted++;
    test_check(accepted && status[COMMIT_APPLIED_BIT] && !status[COMMIT_REJECTED_BIT], $sformatf(
               "%s: COMMIT_STATUS 0x%08h, expected accepted and applied", label, status));
  end else begin
    step_rejected++;
    test_check(!accepted && status[COMMIT_REJECTED_BIT] && status[7:4] == 4'(expected), $sformatf(
               "%s: COMMIT_STATUS 0x%08h, expected rejected with code %0d", label, status,
               expected));
  end
endtask

task automatic step_write(input step_case_t entry);
  reg_write(REG_RAMP_HEADROOM, entry.headroom);
  reg_write(REG_CAP_TOL_SHIFT, entry.shift);
  reg_write(REG_RAMP_STEP, entry.step);
endtask

task automatic test_dir_step_bound();
  step_case_t cases[$];

  set_watchdog(120_000);

  // Every tolerance from 0 to 7 and a spread of headrooms, each at its bound
  // and one under it
  for (int unsigned shift = 0; shift < 8; shift++) begin
    int unsigned headroom;
    headroom = (shift == 0) ? 15 : (shift % 3);
    cases.push_back(step_case(headroom, shift, step_bound(headroom, shift)));
  end
  cases.push_back(step_case(0, 3, step_bound(0, 3)));
  cases.push_back(step_case(1, 2, step_bound(1, 2)));
  cases.push_back(step_case(1, 1, step_bound(1, 1)));

  // AT AND UNDER THE BOUND
  foreach (cases[index]) begin
    step_case_t entry;
    string label;
    entry = cases[index];
    label = $sformatf("headroom %0d shift %0d step %0d", entry.headroom, entry.shift, entry.step);
    test_check(entry.step < (1 << STEP_W), $sformatf("%s: step past the field", label));
    step_write(entry);
    step_commit({label, " at the bound"}, 0);
    entry.step--;
    step_write(entry);
    step_commit({label, " less one"}, 8);
  end

  // TOLERANCE ONLY
  // Step 128 at headroom 1 is the bound at shifts 3 and 4, legal from shift
  // 3 up and not below. Step 96 is legal only from shift 5 up. Each commit
  // after the first of each group writes CAP_TOL_SHIFT alone.
  step_write(step_case(1, 3, 128));
  step_commit("step 128 at shift 3", 0);
  reg_write(REG_CAP_TOL_SHIFT, 1);
  step_commit("shift 1 alone under step 128", 8);
  reg_write(REG_CAP_TOL_SHIFT, 2);
  step_commit("shift 2 alone under step 128", 8);
  reg_write(REG_CAP_TOL_SHIFT, 4);
  step_commit("shift 4 alone under step 128", 0);
  reg_write(REG_CAP_TOL_SHIFT, 0);
  step_commit("shift 0 alone under step 128", 8);
  step_write(step_case(1, 5, 96));
  step_commit("step 96 at shift 5", 0);
  reg_write(REG_CAP_TOL_SHIFT, 3);
  step_commit("shift 3 alone under step 96", 8);
  reg_write(REG_CAP_TOL_SHIFT, 7);
  step_commit("shift 7 alone under step 96", 0);

  // ORDER
  // HOLD (5) comes before STEP, and STEP before WATCHDOG (9)
  step_write(step_case(1, 1, 191));
  reg_write(REG_DROOP_HOLD, 7);
  step_commit("hold 7 and step 191 at shift 1", 5);
  reg_write(REG_DROOP_HOLD, 255);
  reg_write(REG_WD_LIMIT, 10);
  step_commit("watchdog limit 10 and step 191 at shift 1", 8);
  reg_write(REG_WD_LIMIT, 96);
  step_commit("step 191 at shift 1", 8);
  step_write(step_case(1, 3, 128));
  step_commit("reset step and shift", 0);

  measure("commits", real'(step_commits), "commits");
  measure("accepted", real'(step_accepted), "commits");
  measure("rejected", real'(step_rejected), "commits");
  test_check(step_commits == 2 * cases.size() + 12, "not every commit was checked");
endtask
