// Golden memory image, single-writer check and error counting

// An I/O write seen at the slave port whose effect is not yet in the image
class hn_io_pend;
  line_data_t data;
  line_strb_t strb;
  bit applied;
endclass

class hn_checker;
  hn_cfg cfg;
  longint now;
  int errors;
  int max_print = 40;

  // Last globally ordered value of every line that was ever changed,
  // with the cycle each value became current
  line_data_t golden[lidx_t];
  line_data_t hist_val[lidx_t][$];
  longint hist_t[lidx_t][$];

  // I/O writes accepted but not yet acknowledged, per line, in order
  hn_io_pend io_pend[lidx_t][$];

  // Readable copies per line: agents in E or M, agents in S
  agent_vec_t em_vec[lidx_t];
  agent_vec_t s_vec[lidx_t];

  // Every line an agent ever touched, for the directory comparison
  bit touched[line_addr_t];

  // Lines whose memory data is poisoned or in error on purpose
  bit poisoned[lidx_t];
  // Uncorrectable errors injected where the line is not known (data-buffer
  // words): any line may arrive poisoned, and is left unchecked from then on
  bit poison_any;

  function new(hn_cfg c);
    cfg = c;
  endfunction

  function void error(string msg);
    errors++;
    if (errors <= max_print) $display("[%0d] ERROR %s", now, msg);
    if (errors == max_print + 1) $display("[%0d] further errors are counted only", now);
  endfunction

  function void note(string msg);
    if (cfg.trace) $display("[%0d] %s", now, msg);
  endfunction

  // Poisoned data for a line is acceptable
  function bit poison_ok(lidx_t l);
    if (poisoned.exists(l)) return 1;
    if (!poison_any) return 0;
    poisoned[l] = 1;
    return 1;
  endfunction

  function line_data_t get(lidx_t l);
    if (golden.exists(l)) return golden[l];
    return init_line(l);
  endfunction

  function void put(lidx_t l, line_data_t d);
    if (!golden.exists(l)) begin
      hist_val[l].push_back(init_line(l));
      hist_t[l].push_back(0);
    end
    golden[l] = d;
    hist_val[l].push_back(d);
    hist_t[l].push_back(now);
    if (hist_val[l].size() > 16) begin
      void'(hist_val[l].pop_front());
      void'(hist_t[l].pop_front());
    end
  endfunction

  // Value with the first n pending I/O writes applied
  function line_data_t with_io(lidx_t l, int n);
    line_data_t d;
    d = get(l);
    if (!io_pend.exists(l)) return d;
    for (int i = 0; i < n && i < io_pend[l].size(); i++) begin
      if (!io_pend[l][i].applied) d = merge_line(d, io_pend[l][i].data, io_pend[l][i].strb);
    end
    return d;
  endfunction

  // A copy that an agent has just received or reads must equal the last
  // ordered value. I/O writes in flight may or may not be in it yet; once
  // an agent has seen one it is part of the image.
  function void check(string who, line_addr_t line, line_data_t d);
    lidx_t l;
    int n;
    l = line_index(line);
    if (poisoned.exists(l)) return;
    if (d == get(l)) return;
    n = io_pend.exists(l) ? io_pend[l].size() : 0;
    for (int i = 1; i <= n; i++) begin
      if (d == with_io(l, i)) begin
        put(l, d);
        for (int j = 0; j < i; j++) io_pend[l][j].applied = 1;
        return;
      end
    end
    error($sformatf(
          "%s: line %h data differs from the last ordered store\n  got  %h\n  want %h",
          who,
          line,
          d,
          get(
              l
          )
          ));
  endfunction

  // Data returned to the I/O port may be any value the line held while
  // the read was in flight
  function bit seen_between(lidx_t l, longint t0, longint t1, line_data_t d, line_strb_t mask);
    int n;
    if ((d & strb_bits(mask)) == (get(l) & strb_bits(mask))) return 1;
    if (hist_val.exists(l)) begin
      n = hist_val[l].size();
      for (int i = 0; i < n; i++) begin
        // value i was current from hist_t[i] until hist_t[i+1]
        if (hist_t[l][i] <= t1 && (i == n - 1 || hist_t[l][i+1] >= t0)) begin
          if ((d & strb_bits(mask)) == (hist_val[l][i] & strb_bits(mask))) return 1;
        end
      end
    end
    if (io_pend.exists(l)) begin
      for (int i = 1; i <= io_pend[l].size(); i++) begin
        if ((d & strb_bits(mask)) == (with_io(l, i) & strb_bits(mask))) return 1;
      end
    end
    return 0;
  endfunction

  function line_data_t strb_bits(line_strb_t s);
    line_data_t m;
    for (int i = 0; i < BEATS * STRB_W; i++) m[i*8+:8] = s[i] ? 8'hFF : 8'h00;
    return m;
  endfunction

  function void io_write_start(lidx_t l, line_data_t d, line_strb_t s);
    hn_io_pend p;
    p = new();
    p.data = d;
    p.strb = s;
    io_pend[l].push_back(p);
  endfunction

  // The oldest I/O write to the line has been acknowledged
  function void io_write_done(lidx_t l);
    hn_io_pend p;
    if (!io_pend.exists(l) || io_pend[l].size() == 0) begin
      error($sformatf("I/O write response for line index %h with no write pending", l));
      return;
    end
    p = io_pend[l].pop_front();
    if (!p.applied) put(l, merge_line(get(l), p.data, p.strb));
    if (io_pend[l].size() == 0) io_pend.delete(l);
  endfunction

  // Single writer or multiple readers, checked at every state change
  function void set_state(int agent, line_addr_t line, cstate_e cs);
    lidx_t l;
    agent_vec_t em;
    agent_vec_t s;
    l = line_index(line);
    touched[line] = 1;
    em = em_vec.exists(l) ? em_vec[l] : '0;
    s = s_vec.exists(l) ? s_vec[l] : '0;
    em[agent] = (cs == CS_E || cs == CS_M);
    s[agent] = (cs == CS_S);
    em_vec[l] = em;
    s_vec[l] = s;
    if ($countones(em) > 1 || (em != 0 && s != 0)) begin
      error($sformatf("line %h: readable copies break single writer: E/M %h, S %h", line, em, s));
    end
  endfunction

  // An agent that fills E or M must be the owner the model records, because
  // no later request of the line can be served before its COMP_ACK
  function void owner_check(int agent, line_addr_t line, string how);
    int ds;
    int own;
    ds  = hn_model_dir_state(longint'(line));
    own = hn_model_dir_owner(longint'(line));
    if ((ds != int'(DIR_P) && ds != int'(DIR_PS)) || own != agent) begin
      error($sformatf(
            "line %h: agent %0d fills E or M (%s), directory state %0d owner %0d",
            line,
            agent,
            how,
            ds,
            own
            ));
    end
  endfunction

  // Reset of the whole system: every copy is gone and memory is the truth
  function void resync(line_data_t mem_lines[lidx_t]);
    golden.delete();
    hist_val.delete();
    hist_t.delete();
    io_pend.delete();
    em_vec.delete();
    s_vec.delete();
    foreach (mem_lines[l]) put(l, mem_lines[l]);
  endfunction
endclass
