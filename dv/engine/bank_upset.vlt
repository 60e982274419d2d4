`verilator_config
// Test-only access of the engine_upset build (dv/engine/test_engine.py): the state bank's lane
// registers writable, so that test_eng_bank_upset flips a data bit in one; the bank's check
// enables readable; the core checker's injection flag writable, to tell it of the upset.
public_flat_rw -module "hce_core_bank" -var "lane_q_o"
public_flat_rd -module "hce_core_bank" -var "chk_en_i"
public_flat_rw -module "hce_core_chk" -var "inj_seen_q"
