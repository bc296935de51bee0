// =============================================================================
// jj_tb_sum_held.svh
// Checksums of the held values with their guard bits
// =============================================================================

// sum of (index + 1) times the held value per class, guard bits included
function automatic void sum_held();
  logic [ FfeHeldW-1:0] ffe;
  logic [GainHeldW-1:0] gain;
  logic [ DfeHeldW-1:0] dfe;
  for (int index = 0; index < 3; index++) held_checksum[index] = 0;
  for (int pair = 0; pair < 4; pair++) begin
    for (int tap = 0; tap < FfeTaps; tap++) begin
      ffe = dut.u_ffe_sum.ffe_held[pair][tap];
      held_checksum[HeldFfe] += longint'(pair * FfeTaps + tap + 1) * longint'(signed'(ffe));
    end
    gain = dut.u_ffe_sum.gain_held[pair][0];
    held_checksum[HeldGain] += longint'(pair + 1) * longint'(gain);
    for (int tap = 1; tap <= DfeTaps; tap++) begin
      dfe = dut.u_tail_dfe.held[pair][tap];
      held_checksum[HeldDfe] += longint'(pair * DfeTaps + tap) * longint'(signed'(dfe));
    end
  end
endfunction
