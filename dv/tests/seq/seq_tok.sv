// seq_tok: the result-token checks shared by the sequencer, cluster-channel and permute-unit
// benches (doc/units/seq.rst and doc/units/perm.rst, "Result stage and byte enables"; the
// writeback specification, result tokens). A token of instruction i either completes it
// (lane_we = 0, last = 1) or writes one whole word: all lane enables set, a word the reference
// model writes for i, not written before and above the previous word of i, whose merged value
// (be_new bytes from data, be_one bytes all ones, the others from old) equals the model's.
// The caller reports the returned message with its own failure function.
// The merge reads only the data, byte-enable and old-word fields of a token: the linter's
// unused-bits warning on the token argument is waived for this class.
/* verilator lint_off UNUSEDSIGNAL */
class seq_tok;
  localparam int unsigned NL = pip_cfg_pkg::NLANES;

  // Error classes of a token
  typedef enum int {
    TOK_OK,    // a valid completion token or a new word with the model's value
    TOK_FORM,  // lane enables, word or order wrong (nothing recorded)
    TOK_VALUE  // a new word whose value differs from the model's (recorded as written)
  } tok_err_e;

  // The word a token writes: per byte new data, all ones or the old destination.
  static function pip_pkg::pip_eg_t merged(pip_pkg::pip_res_t r);
    pip_pkg::pip_eg_t v;
    for (int unsigned l = 0; l < NL; l++) begin
      for (int unsigned j = 0; j < 8; j++) begin
        v[l][8*j+:8] = r.be_new[l][j] ? r.data[l][8*j+:8] :
            (r.be_one[l][j] ? 8'hFF : r.old[l][8*j+:8]);
      end
    end
    return v;
  endfunction

  // Checks token r of instruction i. any_completion: a completion token may also end an
  // instruction that writes words (PERM); otherwise only one that writes none. A new word is
  // recorded in i (written, last_word) and returned in v with wrote = 1.
  static function tok_err_e check(seq_insn i, pip_pkg::pip_res_t r, bit any_completion,
                                  output string msg, output bit wrote, output pip_pkg::pip_eg_t v);
    int w;
    w = int'(r.word);
    msg = "";
    wrote = 1'b0;
    v = '0;
    if (r.lane_we == 0) begin
      if (!r.last || (!any_completion && i.exp_word.size() != 0)) begin
        msg = $sformatf(
            "completion token (last %b) of %s, which writes %0d words",
            r.last,
            i.describe(),
            i.exp_word.size()
        );
        return TOK_FORM;
      end
      return TOK_OK;
    end
    if (r.lane_we != '1) begin
      msg = $sformatf("token lane_we %b of %s", r.lane_we, i.describe());
      return TOK_FORM;
    end
    if (!i.exp_word.exists(w)) begin
      msg = $sformatf("word %0d written by %s, which does not write it", w, i.describe());
      return TOK_FORM;
    end
    if (i.written.exists(w) || w <= i.last_word) begin
      msg = $sformatf("word %0d written again or out of order by %s", w, i.describe());
      return TOK_FORM;
    end
    v = merged(r);
    wrote = 1'b1;
    i.written[w] = 1'b1;
    i.last_word = w;
    if (v !== i.exp_word[w]) begin
      msg = $sformatf("word %0d of %s: %h, expected %h", w, i.describe(), v, i.exp_word[w]);
      return TOK_VALUE;
    end
    return TOK_OK;
  endfunction

  // At the last token of i: every word the model writes has been written ("" when so).
  static function string check_last(seq_insn i);
    if (i.written.size() == i.exp_word.size()) return "";
    return $sformatf(
        "last token of %s after %0d of %0d words", i.describe(), i.written.size(), i.exp_word.size()
    );
  endfunction
endclass
/* verilator lint_on UNUSEDSIGNAL */
