// New DATA placement of one direction, predicted from the slot timing of its lanes
class gfl_tb_share_model;
  int weight[8];  // 2 for PAM4 and 1 for NRZ, or all 1 for plain rotation

  // SLOTS AND QUEUES
  longint slot_due[8][$];  // cycles of the lanes' coming slot requests
  int depth[8];
  int tail_bank[8];  // bank of the last DATA queued, -1 when none
  longint flit_ready[$];  // first cycle each waiting flit can be placed
  int flit_bank[$];

  // DEFICIT ROUND ROBIN
  int deficit[8];
  int next_lane;

  // RESULTS
  longint placed[8];
  longint urgent_picks;
  longint deficit_picks;

  function new(int weight[8]);
    this.weight = weight;
    foreach (tail_bank[l]) tail_bank[l] = -1;
    deficit = weight;
  endfunction

  function void slot_request(int lane, longint cycle);
    slot_due[lane].push_back(cycle);
  endfunction

  // A flit taken at the client in this cycle can be placed from the next one
  function void accept(longint index, longint cycle);
    flit_ready.push_back(cycle + 1);
    flit_bank.push_back(int'(index & 3));
  endfunction

  // Lane for a flit of the given bank, or -1 when none may take it
  function int pick(int bank, bit [7:0] due, bit [7:0] taken);
    bit [7:0] open;
    bit [7:0] urgent;
    bit [7:0] credit;
    for (int l = 0; l < 8; l++) begin
      open[l] = depth[l] < 2 && !taken[l] && tail_bank[l] != bank;
      urgent[l] = open[l] && due[l] && depth[l] == 0;
      credit[l] = open[l] && deficit[l] > 0;
    end
    if (open == 0) return -1;

    // Due with an empty queue first
    if (urgent != 0) begin
      for (int k = 0; k < 8; k++) begin
        int l = (next_lane + k) % 8;
        if (!urgent[l]) continue;
        if (deficit[l] > 0) deficit[l]--;
        urgent_picks++;
        return l;
      end
    end

    // Refill once no open lane has deficit left
    if (credit == 0) begin
      deficit = weight;
      for (int l = 0; l < 8; l++) credit[l] = open[l] && deficit[l] > 0;
    end
    for (int k = 0; k < 8; k++) begin
      int l = (next_lane + k) % 8;
      if (!credit[l]) continue;
      deficit[l]--;
      next_lane = (l + 1) % 8;
      deficit_picks++;
      return l;
    end
    return -1;
  endfunction

  function void step(longint cycle);
    bit [7:0] due;
    bit [7:0] taken;
    for (int l = 0; l < 8; l++) begin
      while (slot_due[l].size() > 0 && slot_due[l][0] < cycle) void'(slot_due[l].pop_front());
      due[l] = slot_due[l].size() > 0 && slot_due[l][0] == cycle;
    end

    // Two new flits per cycle at most
    taken = '0;
    for (int k = 0; k < 2; k++) begin
      int lane;
      if (flit_ready.size() == 0 || flit_ready[0] > cycle) break;
      lane = pick(flit_bank[0], due, taken);
      if (lane < 0) break;
      taken[lane] = 1'b1;
      depth[lane]++;
      tail_bank[lane] = flit_bank[0];
      placed[lane]++;
      void'(flit_ready.pop_front());
      void'(flit_bank.pop_front());
    end

    // Slots take the queue heads, and an empty slot clears the tail
    for (int l = 0; l < 8; l++) begin
      if (!due[l]) continue;
      if (depth[l] > 0) depth[l]--;
      else tail_bank[l] = -1;
    end
  endfunction
endclass
