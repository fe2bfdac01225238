// =============================================================================
// agt_sched_util.svh : random source, heap and index sort
// =============================================================================

// -----------------------------------------------------------------------------
// Seeded random source
// -----------------------------------------------------------------------------
// xorshift64*, so a seed gives the same stream whatever else draws from
// $urandom in the same run.
class agt_sched_random;
  protected longint unsigned state;

  function new(longint unsigned seed = 1);
    reseed(seed);
  endfunction

  function void reseed(longint unsigned seed);
    state = seed ^ 64'h9E37_79B9_7F4A_7C15;
    if (state == 0) state = 64'h2545_F491_4F6C_DD1D;
    void'(next());
  endfunction

  function longint unsigned next();
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    return state * 64'h2545_F491_4F6C_DD1D;
  endfunction

  // uniform in [0, 1)
  function real uniform();
    longint unsigned bits;
    bits = next() >> 11;
    return real'(bits) / 9007199254740992.0;
  endfunction

  // uniform integer in [lo, hi]
  function int range(int lo, int hi);
    longint unsigned span;
    span = longint'(hi) - longint'(lo) + 1;
    return lo + int'(next() % span);
  endfunction

  function real normal(real mean, real sigma);
    real u1, u2;
    u1 = 1.0 - uniform();
    u2 = uniform();
    return mean + sigma * $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
  endfunction
endclass

// -----------------------------------------------------------------------------
// Min-heap on {real key, integer tie}
// -----------------------------------------------------------------------------
class agt_sched_heap;
  protected real    key_q[$];
  protected longint tie_q[$];
  protected int     val_q[$];

  function int size();
    return val_q.size();
  endfunction

  function void clear();
    key_q.delete();
    tie_q.delete();
    val_q.delete();
  endfunction

  protected function bit less(int a, int b);
    if (key_q[a] != key_q[b]) return key_q[a] < key_q[b];
    return tie_q[a] < tie_q[b];
  endfunction

  protected function void swap(int a, int b);
    real    k;
    longint t;
    int     v;
    k = key_q[a]; key_q[a] = key_q[b]; key_q[b] = k;
    t = tie_q[a]; tie_q[a] = tie_q[b]; tie_q[b] = t;
    v = val_q[a]; val_q[a] = val_q[b]; val_q[b] = v;
  endfunction

  function void push(real key, longint tie, int value);
    int i;
    key_q.push_back(key);
    tie_q.push_back(tie);
    val_q.push_back(value);
    i = val_q.size() - 1;
    while (i > 0 && less(i, (i - 1) / 2)) begin
      swap(i, (i - 1) / 2);
      i = (i - 1) / 2;
    end
  endfunction

  function real top_key();
    return key_q[0];
  endfunction

  function int top_value();
    return val_q[0];
  endfunction

  function void pop();
    int i, n, child;
    n = val_q.size() - 1;
    key_q[0] = key_q[n];
    tie_q[0] = tie_q[n];
    val_q[0] = val_q[n];
    void'(key_q.pop_back());
    void'(tie_q.pop_back());
    void'(val_q.pop_back());
    i = 0;
    forever begin
      child = 2 * i + 1;
      if (child >= n) break;
      if (child + 1 < n && less(child + 1, child)) child++;
      if (!less(child, i)) break;
      swap(i, child);
      i = child;
    end
  endfunction
endclass

// -----------------------------------------------------------------------------
// Stable index sort on a 64-bit key
// -----------------------------------------------------------------------------
// Keys must lie in [0, 2^39), so the index fits in the low 24 bits.
function automatic void agt_sched_sort_index(longint key[$], ref int index[$]);
  longint packed_q[$];
  index.delete();
  foreach (key[i]) packed_q.push_back((key[i] << 24) | longint'(i));
  packed_q.sort();
  foreach (packed_q[i]) index.push_back(int'(packed_q[i] & 64'hFF_FFFF));
endfunction
