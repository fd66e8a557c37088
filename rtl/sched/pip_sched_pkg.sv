// pip_sched_pkg: definitions shared by the scheduler's modules.
//
// Order keys of segment accesses (the scheduler specification, "Scoreboard entry"): a segment
// access writes (loads) or reads (stores) its field groups of 2^k words in (EG, field) order.
// The key of word a is a rotated right by k bits over VRF_WORD_W bits: the EG offset inside
// the field group in the high bits, the field group in the low bits, so keys increase in that
// order and a pointer in keys tells which words have been written or read. k = 0 (every
// one-field instruction) gives the word itself. An entry holds k one-hot over 0 .. K_MAX,
// K_MAX = 2 + log2(EGS_PER_REG): two or more fields of at most four registers each.
package pip_sched_pkg;
  import pip_pkg::*;

  localparam int unsigned FG_KN = 3 + $clog2(EGS_PER_REG);  // key shifts 0 .. K_MAX

  typedef logic [FG_KN-1:0] pip_fg_k_t;  // one-hot key shift

  // Key of word a under the one-hot key shift ksel: an AND-OR over the FG_KN rotations of a,
  // which are wiring.
  function automatic pip_word_t f_key(pip_word_t a, pip_fg_k_t ksel);
    pip_word_t key;
    key = '0;
    for (int unsigned k = 0; k < FG_KN; k++) begin
      if (ksel[k]) key = key | pip_word_t'((a >> k) | (a << (VRF_WORD_W - k)));
    end
    return key;
  endfunction

  // Inverse of f_key (for assertions): the word of a key, rotated left by k
  function automatic pip_word_t f_key_word(pip_word_t key, pip_fg_k_t ksel);
    pip_word_t word;
    word = '0;
    for (int unsigned k = 0; k < FG_KN; k++) begin
      if (ksel[k]) word = word | pip_word_t'((key << k) | (key >> (VRF_WORD_W - k)));
    end
    return word;
  endfunction

endpackage
