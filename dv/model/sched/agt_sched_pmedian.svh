// =============================================================================
// agt_sched_pmedian.svh : directional p-median tiers and demand sets
// =============================================================================

// -----------------------------------------------------------------------------
// Demand sets
// -----------------------------------------------------------------------------
class agt_sched_demand;
  agt_sched_random rng;

  function new(longint unsigned seed = 1);
    rng = new(seed);
  endfunction

  // one draw in [0, 1]
  function real unit(agt_sched_dist_e shape);
    real x;
    case (shape)
      DIST_UNIFORM:    x = rng.uniform();
      DIST_TRIANGLE:   x = 0.5 * (rng.uniform() + rng.uniform());
      DIST_INCREASING: x = $sqrt(rng.uniform());
      DIST_DECREASING: x = 1.0 - $sqrt(rng.uniform());
      DIST_UNIMODAL: begin
        do x = rng.normal(0.5, 0.125); while (x < 0.0 || x > 1.0);
      end
      default: begin
        do x = rng.normal((rng.uniform() < 0.5) ? 0.25 : 0.75, 0.08);
        while (x < 0.0 || x > 1.0);
      end
    endcase
    return x;
  endfunction

  function void draw(agt_sched_dist_e shape, int count, real lo, real hi, ref real demand[$]);
    demand.delete();
    repeat (count) demand.push_back(lo + (hi - lo) * unit(shape));
  endfunction
endclass

// -----------------------------------------------------------------------------
// Directional p-median by dynamic programming
// -----------------------------------------------------------------------------
// cost[k][n] is the least total supply serving the n smallest demands with k
// supply points, each supply point being the largest demand it serves.
class agt_sched_pmedian;
  localparam real WEIGHT_MAX = 8191.0;

  real supply[$];
  real excess;

  function real choose(real demand[$], int points);
    real    sorted[$];
    real    cost[][];
    int     cut[][];
    int     count, k, n, q;
    real    total, trial;

    sorted = demand;
    sorted.sort();
    count  = sorted.size();
    supply.delete();
    excess = 0.0;
    if (count == 0) return 0.0;
    if (points > count) points = count;

    cost = new[points + 1];
    cut  = new[points + 1];
    foreach (cost[i]) begin
      cost[i] = new[count + 1];
      cut[i]  = new[count + 1];
    end

    // one supply point
    for (n = 1; n <= count; n++) begin
      cost[1][n] = real'(n) * sorted[n-1];
      cut[1][n]  = 0;
    end

    // k supply points, the last serving demands q+1 to n
    for (k = 2; k <= points; k++) begin
      for (n = k; n <= count; n++) begin
        cost[k][n] = -1.0;
        for (q = k - 1; q <= n - 1; q++) begin
          trial = cost[k-1][q] + real'(n - q) * sorted[n-1];
          if (cost[k][n] < 0.0 || trial < cost[k][n]) begin
            cost[k][n] = trial;
            cut[k][n]  = q;
          end
        end
      end
    end

    // walk back the cuts
    n = count;
    for (k = points; k >= 1; k--) begin
      supply.push_front(sorted[n-1]);
      n = cut[k][n];
    end
    for (int i = supply.size() - 1; i > 0; i--)
      if (supply[i] == supply[i-1]) supply.delete(i);

    total = 0.0;
    foreach (sorted[i]) total += sorted[i];
    excess = cost[points][count] - total;
    return excess;
  endfunction

  // index of the smallest supply point at or above a demand
  function int tier_of(real demand);
    foreach (supply[i]) if (supply[i] >= demand) return i;
    return supply.size() - 1;
  endfunction

  // Tier inverse weights, the highest rate getting base. INV_WEIGHT is at
  // most 8,191, so the caller keeps the rate spread within 8,191 / base
  // (128 at the base of 64), and a larger value is clamped there.
  function int inv_weight(int tier, int base = 64);
    real value;
    value = real'(base) * supply[supply.size() - 1] / supply[tier];
    if (value > WEIGHT_MAX) value = WEIGHT_MAX;
    return $rtoi(value + 0.5);
  endfunction
endclass
