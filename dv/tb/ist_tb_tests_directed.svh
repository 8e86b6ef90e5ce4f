// Directed cases of single rules of the interface specification

class ist_tb_tests_directed extends ist_tb_tests_iommu;

function automatic bit same_result(full_result_t a, full_result_t b);
  if (a.fault != b.fault || a.gpa != b.gpa || a.implicit_access != b.implicit_access ||
      a.implicit_write != b.implicit_write)
    return 1'b0;
  if (a.fault) return a.cause == b.cause;
  return a.pa == b.pa && a.size == b.size && a.pbmt == b.pbmt;
endfunction

function automatic full_result_t result_of(ist_core_rsp_t rsp);
  full_result_t r;
  r = '{default: 0};
  r.fault = rsp.fault;
  r.cause = rsp.cause;
  r.pa = rsp.pa;
  r.size = rsp.size;
  r.pbmt = rsp.pbmt;
  r.gpa = rsp.gpa;
  r.implicit_access = rsp.implicit_access;
  r.implicit_write = rsp.implicit_write;
  return r;
endfunction

function automatic string result_text(full_result_t r);
  if (r.fault)
    return $sformatf("fault cause %0d gpa %h implicit %0d write %0d", r.cause, r.gpa, r.implicit_access,
                     r.implicit_write);
  return $sformatf("pa %h size %0d pbmt %0d", r.pa, r.size, r.pbmt);
endfunction

function automatic full_result_t fault_result(int cause, longint unsigned gpa = 0, bit implicit_access = 0,
                                              bit implicit_write = 0);
  full_result_t r;
  r = '{default: 0};
  r.fault = 1;
  r.cause = cause;
  r.gpa = gpa;
  r.implicit_access = implicit_access;
  r.implicit_write = implicit_write;
  return r;
endfunction

function automatic full_result_t ok_result(longint unsigned pa, ist_size_e size, int pbmt);
  full_result_t r;
  r = '{default: 0};
  r.pa = pa;
  r.size = size;
  r.pbmt = pbmt;
  return r;
endfunction

// The model must give the rule's answer, so that the scoreboard checks the same thing
function automatic void expect_model(string what, full_result_t model, full_result_t want, string tag);
  checked++;
  if (!same_result(model, want))
    tb_error($sformatf("%s: the model gives %s, the rule %s", what, result_text(model), result_text(want)), tag);
endfunction

function automatic void expect_answer(string what, ist_core_rsp_t rsp, full_result_t want, string tag);
  checked++;
  if (!same_result(result_of(rsp), want))
    tb_error($sformatf("%s: answered %s, expected %s", what, result_text(result_of(rsp)), result_text(want)), tag);
endfunction

function automatic int guest_fault_cause(ist_access_e access);
  return access == ACC_FETCH ? 20 : (access == ACC_STORE || access == ACC_AMO) ? 23 : 21;
endfunction

// G-only requests whose VA is wider than the G stage

task automatic g_only_case(int gi, longint unsigned va, longint unsigned hpa);
  ist_access_e kinds[3];
  kinds = '{ACC_FETCH, ACC_LOAD, ACC_STORE};
  foreach (kinds[i]) begin
    ist_core_req_t r;
    ist_core_rsp_t rsp;
    full_result_t  want;
    string         what;
    what = $sformatf("hgatp mode %0d va %h %s", guests[gi].hgatp >> 60, va, kinds[i].name());
    want = hpa != 0 ? ok_result(hpa | (va & 64'hfff), SZ_4K, 0) : fault_result(guest_fault_cause(kinds[i]));
    r = make_vreq(0, gi, va, kinds[i], PRIV_U, ST_GUEST);
    run_alone(0, r, rsp);
    expect_model(what, expected_result, want, "g_only_wide_model");
    expect_answer(what, rsp, want, "g_only_wide_gpa");
  end
endtask

task automatic test_g_only_wide_va();
  int g39;
  int g48;
  full_setup();
  g39 = new_guest(0, 3, 5, 0);
  g48 = new_guest(0, 4, 6, 0);

  // Guest RAM at the top of each G stage, and at GPA 0x1000, where a VA cut to the
  // width of the gpa field would land
  void'(ist_gpt_map(guests[g39].groot, 3, 64'h0000_01ff_ffff_f000, 0, pte_of(64'h30_0001, G_LEAF), cycle));
  void'(ist_gpt_map(guests[g39].groot, 3, 64'h1000, 0, pte_of(64'h30_0002, G_LEAF), cycle));
  void'(ist_gpt_map(guests[g48].groot, 4, 64'h0003_ffff_ffff_f000, 0, pte_of(64'h30_0003, G_LEAF), cycle));
  void'(ist_gpt_map(guests[g48].groot, 4, 64'h1000, 0, pte_of(64'h30_0004, G_LEAF), cycle));
  start_block();

  g_only_case(g39, 64'hff00_0000_0000_1000, 0);
  g_only_case(g39, 64'h0000_0200_0000_0000, 0);
  g_only_case(g39, 64'h0000_0200_0000_1010, 0);
  g_only_case(g39, 64'h0000_01ff_ffff_f010, 64'h3_0000_1000);
  g_only_case(g39, 64'h0000_0000_0000_1018, 64'h3_0000_2000);
  g_only_case(g48, 64'hff00_0000_0000_1000, 0);
  g_only_case(g48, 64'h0004_0000_0000_0000, 0);
  g_only_case(g48, 64'h0004_0000_0000_1010, 0);
  g_only_case(g48, 64'h0003_ffff_ffff_f010, 64'h3_0000_3000);
  g_only_case(g48, 64'h0000_0000_0000_1018, 64'h3_0000_4000);
endtask

endclass
