dv/skew/chain/ost_chain_tb.sv
