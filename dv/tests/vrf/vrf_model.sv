// vrf_model: port-level model of the VRF written from doc/units/vrf.rst: the stored codeword
// of every (lane, word), the v0 copy, the two-stage read arbitration (port winner, then bank
// winner, oldest first, ties to the lower requester index), SECDED decoding of reads with the
// independent secded_model, the ECC event aggregation (doubles first, then lowest
// lane * NBANKS + bank) and the error injection of the control block.
class vrf_model;
  localparam int unsigned NL = pip_cfg_pkg::NLANES;
  localparam int unsigned NW = pip_pkg::VRF_WORDS;
  localparam int unsigned NB = pip_pkg::NBANKS;

  secded_model                         code;
  logic        [   pip_pkg::ECC_W-1:0] store      [NL][NW];
  logic        [pip_cfg_pkg::VLEN-1:0] v0;
  bit                                  einj_armed;
  int unsigned                         einj_lane;
  int unsigned                         einj_bank;
  logic        [   pip_pkg::ECC_W-1:0] einj_flip;

  function void arm(int unsigned lane, int unsigned bank, logic [pip_pkg::ECC_W-1:0] flip);
    einj_armed = 1'b1;
    einj_lane  = lane;
    einj_bank  = bank;
    einj_flip  = flip;
  endfunction

  function logic [pip_cfg_pkg::VLEN-1:0] v0_copy();
    return v0;
  endfunction

  function new();
    code = new();
    clear();
  endfunction

  // State after the init sequence: every word holds the all-zero codeword.
  function void clear();
    for (int unsigned l = 0; l < NL; l++) for (int unsigned w = 0; w < NW; w++) store[l][w] = '0;
    v0         = '0;
    einj_armed = 1'b0;
  endfunction

  static function int unsigned age(pip_pkg::pip_sbid_t id, pip_pkg::pip_sbid_t head);
    return int'(pip_pkg::pip_sbid_t'(id - head));
  endfunction

  // Requester i has priority over j.
  static function bit prio_over(int unsigned i, int unsigned j,
                                pip_pkg::pip_vrf_rreq_t rq[pip_pkg::NRQ], pip_pkg::pip_sbid_t head);
    int unsigned ai;
    int unsigned aj;
    ai = age(rq[i].sb_id, head);
    aj = age(rq[j].sb_id, head);
    return ai < aj || (ai == aj && i < j);
  endfunction

  // Grants of one cycle and the number of port winners that lost only to a bank conflict.
  function void arbitrate(input pip_pkg::pip_vrf_rreq_t rq[pip_pkg::NRQ],
                          input pip_pkg::pip_sbid_t head, input bit enable,
                          output bit gnt[pip_pkg::NRQ], output int unsigned bc);
    int win_port[pip_pkg::NRPORTS];
    int win_bank[NB];
    bc = 0;
    foreach (gnt[i]) gnt[i] = 1'b0;
    if (!enable) return;
    foreach (win_port[p]) win_port[p] = -1;
    foreach (win_bank[b]) win_bank[b] = -1;
    for (int unsigned i = 0; i < pip_pkg::NRQ; i++) begin
      logic [2:0] p;
      if (!rq[i].valid) continue;
      p = 3'(pip_pkg::rq_port(i));
      if (win_port[p] < 0 || prio_over(i, win_port[p], rq, head)) win_port[p] = i;
    end
    foreach (win_port[p]) begin
      logic [1:0] b;
      if (win_port[p] < 0) continue;
      b = rq[win_port[p]].word[1:0];
      if (win_bank[b] < 0 || prio_over(win_port[p], win_bank[b], rq, head))
        win_bank[b] = win_port[p];
    end
    foreach (win_bank[b]) if (win_bank[b] >= 0) gnt[win_bank[b]] = 1'b1;
    foreach (win_port[p]) if (win_port[p] >= 0 && !gnt[win_port[p]]) bc++;
  endfunction

  // Corrected lane words of a read of word w, and the error flags of each lane.
  function void read(input pip_pkg::pip_word_t w, output pip_pkg::pip_eg_t data,
                     output bit single[NL], output bit dbl[NL], output logic [7:0] syn[NL]);
    for (int unsigned l = 0; l < NL; l++) begin
      logic [63:0] d;
      code.decode(store[l][w], d, single[l], dbl[l], syn[l]);
      data[l] = d;
    end
  endfunction

  // The ECC report of the bank reads of one cycle: word_rd[b] >= 0 is the word read from bank b.
  function pip_pkg::pip_ecc_evt_t ecc_report(input int word_rd[NB], output int unsigned n_single,
                                             output int unsigned n_double);
    pip_pkg::pip_ecc_evt_t ev;
    pip_pkg::pip_ecc_evt_t ev_single;
    ev        = '0;
    ev_single = '0;
    n_single  = 0;
    n_double  = 0;
    for (int unsigned l = 0; l < NL; l++) begin
      for (int unsigned b = 0; b < NB; b++) begin
        // the corrected data is not part of the report
        /* verilator lint_off UNUSEDSIGNAL */
        logic [63:0] d;
        /* verilator lint_on UNUSEDSIGNAL */
        bit s;
        bit dbl;
        logic [7:0] syn;
        if (word_rd[b] < 0) continue;
        code.decode(store[l][word_rd[b]], d, s, dbl, syn);
        if (dbl) begin
          if (n_double == 0) begin
            ev.valid    = 1'b1;
            ev.dbl      = 1'b1;
            ev.lane     = pip_pkg::NLANES_W'(l);
            ev.word     = pip_pkg::pip_word_t'(word_rd[b]);
            ev.syndrome = syn;
          end
          n_double++;
        end else if (s) begin
          if (n_single == 0) begin
            ev_single.valid    = 1'b1;
            ev_single.lane     = pip_pkg::NLANES_W'(l);
            ev_single.word     = pip_pkg::pip_word_t'(word_rd[b]);
            ev_single.syndrome = syn;
          end
          n_single++;
        end
      end
    end
    return (n_double > 0) ? ev : ev_single;
  endfunction

  // Applies the writes of one cycle; returns 1 when the armed injection corrupted one of them.
  function bit write(pip_pkg::pip_vrf_wr_t wr[pip_pkg::NWCH]);
    bit done;
    done = 1'b0;
    foreach (wr[c]) begin
      if (!wr[c].valid) continue;
      for (int unsigned l = 0; l < NL; l++) begin
        logic [pip_pkg::ECC_W-1:0] cw;
        if (!wr[c].lane_we[l]) continue;
        cw = wr[c].data[l];
        if (int'(wr[c].word) < int'(pip_pkg::EGS_PER_REG)) begin
          v0[(int'(wr[c].word)*NL+l)*64+:64] = cw[63:0];
        end
        if (einj_armed && !done && l == einj_lane && int'(wr[c].word[1:0]) == einj_bank) begin
          cw ^= einj_flip;
          done = 1'b1;
        end
        store[l][wr[c].word] = cw;
      end
    end
    if (done) einj_armed = 1'b0;
    return done;
  endfunction
endclass
