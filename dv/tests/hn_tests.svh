// The test group that knows a test name
function automatic hn_test_base hn_make_test(string name, hn_cfg c, hn_env e, virtual hn_tb_if v,
                                             longint unsigned s);
  hn_test_basic t_basic;
  hn_test_table t_table;
  hn_test_races t_races;
  hn_test_random t_random;
  hn_test_perf t_perf;
  hn_test_io t_io;
  hn_test_errors t_errors;
  hn_test_directed t_directed;
  hn_test_checks t_checks;
  hn_test_phase t_phase;
  hn_test_cover t_cover;
  hn_test_bad_addr t_bad_addr;
  hn_test_replies t_replies;
  hn_test_stash t_stash;
  t_basic = new(c, e, v, name, s);
  if (t_basic.knows(name)) return t_basic;
  t_table = new(c, e, v, name, s);
  if (t_table.knows(name)) return t_table;
  t_races = new(c, e, v, name, s);
  if (t_races.knows(name)) return t_races;
  t_random = new(c, e, v, name, s);
  if (t_random.knows(name)) return t_random;
  t_perf = new(c, e, v, name, s);
  if (t_perf.knows(name)) return t_perf;
  t_io = new(c, e, v, name, s);
  if (t_io.knows(name)) return t_io;
  t_errors = new(c, e, v, name, s);
  if (t_errors.knows(name)) return t_errors;
  t_directed = new(c, e, v, name, s);
  if (t_directed.knows(name)) return t_directed;
  t_checks = new(c, e, v, name, s);
  if (t_checks.knows(name)) return t_checks;
  t_phase = new(c, e, v, name, s);
  if (t_phase.knows(name)) return t_phase;
  t_cover = new(c, e, v, name, s);
  if (t_cover.knows(name)) return t_cover;
  t_bad_addr = new(c, e, v, name, s);
  if (t_bad_addr.knows(name)) return t_bad_addr;
  t_replies = new(c, e, v, name, s);
  if (t_replies.knows(name)) return t_replies;
  t_stash = new(c, e, v, name, s);
  if (t_stash.knows(name)) return t_stash;
  // nobody knows it, so the base reports it and fails
  return t_basic;
endfunction
