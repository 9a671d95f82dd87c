# Units whose own assertions use implications are read with --ignore-assertions, which also drops
# those of their harness. Each such harness gives its verdict on o_ok instead, is renamed
# cel_lib_proof and is asserted here.
module \cel_lib_proof_top
  wire input 1 \i_clk
  wire \ok
  cell \cel_lib_proof \u_proof
    connect \i_clk \i_clk
    connect \o_ok \ok
  end
  cell $assert \a_ok
    connect \A \ok
    connect \EN 1'1
  end
end
