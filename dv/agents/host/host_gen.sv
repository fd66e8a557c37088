// host_gen: base of the instruction-group classes of the random program (host_gen_*): the
// sequence's shared state and helpers (host_rand_ctx) and its configuration. A group class
// draws its instructions at the sequence's current snapshot and counts them there.
class host_gen;
  host_rand_ctx ctx;
  env_cfg cfg;

  function new(host_rand_ctx c);
    ctx = c;
    cfg = c.cfg;
  endfunction
endclass : host_gen
