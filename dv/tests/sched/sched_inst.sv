// One issued instruction as the scheduler bench's unit emulation executes it.
//
// Micro-op plan: each valid range gives its list of words in access order: lo .. hi for an
// in-order range, the field groups' words in (EG, field) order for the field-group range of a
// segment access (EG j of field groups 0 .. nf, then EG j + 1, as the LSU accesses them,
// sched.rst "Segment accesses"), the words of the group in a random order for an out-of-order
// role. n = the longest list. Micro-op k reads, for an in-order role, entry k*len/n of its
// list (once per word), for an out-of-order role entry k, and writes entry k*len/n of the
// write list on the last micro-op that maps to it, so that every word is written once, in
// list order. A micro-op that the hazard check lets proceed queues its reads (granted
// later, one per requester and cycle) and its write (after a random pipeline latency, and
// only after the reads of every micro-op up to it were granted). The last write carries
// last; an instruction without a write range ends with a completion token once all its reads
// are granted.
class sched_inst;

  typedef sched_ref::rng_t rng_t;

  int sb;
  int unit;
  int port;
  int rq[3];  // VRF requester of each role
  rng_t wr;
  rng_t rd[3];
  int n;
  int k;  // next micro-op to request
  int wl[$];  // write words in order
  int rl[3][$];  // read words per role in order
  // queued reads per role: word, micro-op, earliest grant cycle
  int rdq_word[3][$];
  int rdq_uop[3][$];
  longint rdq_time[3][$];
  // queued writes: word, micro-op, earliest cycle, last, we
  int wq_word[$];
  int wq_uop[$];
  longint wq_time[$];
  bit wq_last[$];
  bit wq_we[$];
  bit finished;  // last write progress sent

  function new(int sb_i, int unit_i, int port_i, rng_t wr_i, rng_t rd_i[3]);
    int len;
    sb   = sb_i;
    unit = unit_i;
    port = port_i;
    wr   = wr_i;
    rd   = rd_i;
    if (wr.v) words_of(wr, wl);
    n = wl.size();
    for (int r = 0; r < 3; r++) begin
      if (!rd[r].v) continue;
      words_of(rd[r], rl[r]);
      if (!rd[r].inord) rl[r].shuffle();
      len = rl[r].size();
      if (len > n) n = len;
    end
    k = 0;
    finished = 1'b0;
  endfunction

  // The words of range g in access order (out-of-order ranges: in word order, shuffled by the
  // caller).
  function void words_of(rng_t g, ref int q[$]);
    q.delete();
    if (g.seg) begin
      int jmax;
      jmax = g.hi - g.lo - g.nf * g.gp;
      for (int j = 0; j <= jmax; j++) begin
        for (int f = 0; f <= g.nf; f++) q.push_back(g.lo + f * g.gp + j);
      end
    end else begin
      for (int a = g.lo; a <= g.hi; a++) q.push_back(a);
    end
  endfunction

  // word index j of micro-op u in a range of length len
  function int map(int u, int len);
    return (u * len) / n;
  endfunction

  function bit rd_at(int r, int u, output int word);
    int len;
    word = 0;
    if (!rd[r].v || u >= n) return 1'b0;
    len = rl[r].size();
    if (!rd[r].inord) begin
      if (u >= len) return 1'b0;
      word = rl[r][u];
      return 1'b1;
    end
    word = rl[r][map(u, len)];
    return (u == 0) || (map(u - 1, len) != map(u, len));
  endfunction

  function bit wr_at(int u, output int word);
    int len;
    word = 0;
    if (!wr.v || u >= n) return 1'b0;
    len  = wl.size();
    word = wl[map(u, len)];
    return (u == n - 1) || (map(u + 1, len) != map(u, len));
  endfunction

  function bit requests_done();
    return k >= n;
  endfunction

  // The hazard request of micro-op k.
  function pip_pkg::pip_hz_req_t request();
    pip_pkg::pip_hz_req_t q;
    int w;
    q = '0;
    q.valid = 1'b1;
    q.sb_id = pip_pkg::pip_sbid_t'(sb);
    for (int r = 0; r < 3; r++) begin
      if (rd_at(r, k, w)) begin
        q.rd_valid[r] = 1'b1;
        q.rd_word[r]  = pip_pkg::VRF_WORD_W'(w);
      end else begin
        q.rd_word[r] = pip_pkg::VRF_WORD_W'($urandom());  // don't-care word
      end
    end
    if (wr_at(k, w)) begin
      q.wr_valid = 1'b1;
      q.wr_word  = pip_pkg::pip_word_t'(w);
    end else begin
      q.wr_word = pip_pkg::pip_word_t'($urandom());
    end
    return q;
  endfunction

  // Micro-op k proceeded in cycle now.
  function void proceed(longint now, int lat);
    int w;
    for (int r = 0; r < 3; r++) begin
      if (rd_at(r, k, w)) begin
        rdq_word[r].push_back(w);
        rdq_uop[r].push_back(k);
        rdq_time[r].push_back(now + 1 + longint'($urandom_range(2)));
      end
    end
    if (wr_at(k, w)) begin
      wq_word.push_back(w);
      wq_uop.push_back(k);
      wq_time.push_back(now + longint'(lat));
      wq_last.push_back(k == n - 1);
      wq_we.push_back(1'b1);
    end
    k++;
  endfunction

  // Completion token of an instruction without a write range, after its last micro-op.
  function void add_token(longint now, int lat);
    wq_word.push_back(0);
    wq_uop.push_back(n);
    wq_time.push_back(now + longint'(lat));
    wq_last.push_back(1'b1);
    wq_we.push_back(1'b0);
  endfunction

  function bit reads_pending_upto(int u);
    for (int r = 0; r < 3; r++) begin
      if (rdq_uop[r].size() > 0 && rdq_uop[r][0] <= u) return 1'b1;
    end
    return 1'b0;
  endfunction

  function bit write_eligible(longint now);
    if (wq_word.size() == 0) return 1'b0;
    if (wq_time[0] > now) return 1'b0;
    return !reads_pending_upto(wq_uop[0]);
  endfunction

  function bit read_eligible(int r, longint now);
    return rdq_word[r].size() > 0 && rdq_time[r][0] <= now;
  endfunction
endclass
