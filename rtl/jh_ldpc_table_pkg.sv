// Decoder code-table selection

package jh_ldpc_table_pkg;

  // Pick a constant of the product or the proof code
  function automatic int unsigned code_z(bit proof);
    return proof ? jh_code_proof_pkg::Z : jh_code_main_pkg::Z;
  endfunction

  function automatic int unsigned code_mb(bit proof);
    return proof ? jh_code_proof_pkg::MB : jh_code_main_pkg::MB;
  endfunction

  function automatic int unsigned code_nb(bit proof);
    return proof ? jh_code_proof_pkg::NB : jh_code_main_pkg::NB;
  endfunction

  function automatic int unsigned code_kb(bit proof);
    return proof ? jh_code_proof_pkg::KB : jh_code_main_pkg::KB;
  endfunction

  function automatic int unsigned code_dc(bit proof);
    return proof ? jh_code_proof_pkg::DC : jh_code_main_pkg::DC;
  endfunction

  function automatic int unsigned code_dv(bit proof);
    return proof ? jh_code_proof_pkg::DV : jh_code_main_pkg::DV;
  endfunction

  // Read one schedule entry
  /* verilator lint_off UNUSEDSIGNAL */
  // Indices are plain integers because only elaboration loops call these
  function automatic int unsigned layer_col(bit proof, int unsigned layer, int unsigned entry);
    if (proof) begin
      return int'(jh_code_proof_pkg::LAYER_COL[layer][entry]);
    end
    return int'(jh_code_main_pkg::LAYER_COL[layer][entry]);
  endfunction

  function automatic int unsigned layer_shift(bit proof, int unsigned layer, int unsigned entry);
    if (proof) begin
      return int'(jh_code_proof_pkg::LAYER_SHIFT[layer][entry]);
    end
    return int'(jh_code_main_pkg::LAYER_SHIFT[layer][entry]);
  endfunction

  function automatic bit layer_valid(bit proof, int unsigned layer, int unsigned entry);
    if (proof) begin
      return jh_code_proof_pkg::LAYER_VALID[layer][entry];
    end
    return jh_code_main_pkg::LAYER_VALID[layer][entry];
  endfunction

  function automatic bit layer_first(bit proof, int unsigned layer, int unsigned entry);
    if (proof) begin
      return jh_code_proof_pkg::LAYER_FIRST[layer][entry];
    end
    return jh_code_main_pkg::LAYER_FIRST[layer][entry];
  endfunction

  function automatic bit layer_last(bit proof, int unsigned layer, int unsigned entry);
    if (proof) begin
      return jh_code_proof_pkg::LAYER_LAST[layer][entry];
    end
    return jh_code_main_pkg::LAYER_LAST[layer][entry];
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Count the valid entries of the schedule
  function automatic int unsigned edge_count(bit proof);
    int unsigned count;
    count = 0;
    for (int unsigned layer = 0; layer < code_mb(proof); layer++) begin
      for (int unsigned entry = 0; entry < code_dc(proof); entry++) begin
        if (layer_valid(proof, layer, entry)) begin
          count++;
        end
      end
    end
    return count;
  endfunction

endpackage
