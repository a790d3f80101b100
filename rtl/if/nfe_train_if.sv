interface nfe_train_if;
  import nfe_pkg::*;

  // writes land in the cycle they are presented
  logic btb_we;
  logic [BTB_SET_W-1:0] btb_set;
  logic [1:0] btb_way;
  btb_entry_t btb_entry;

  logic [BTB_SLOTS-1:0] bim_we;
  logic [BIM_IDX_W-1:0] bim_idx;
  logic [BTB_SLOTS-1:0][1:0] bim_ctr;

  logic [TAGE_MAX_TABLES-1:0][BTB_SLOTS-1:0] tage_we;
  logic [TAGE_MAX_TABLES-1:0][TAGE_IDX_W-1:0] tage_idx;
  tage_entry_t [TAGE_MAX_TABLES-1:0][BTB_SLOTS-1:0] tage_entry;

  logic ind_we;
  logic [IND_IDX_W-1:0] ind_idx;
  ind_entry_t ind_entry;

  modport ctrl(
      output btb_we,
      output btb_set,
      output btb_way,
      output btb_entry,
      output bim_we,
      output bim_idx,
      output bim_ctr,
      output tage_we,
      output tage_idx,
      output tage_entry,
      output ind_we,
      output ind_idx,
      output ind_entry
  );

  modport bpu(
      input btb_we,
      input btb_set,
      input btb_way,
      input btb_entry,
      input bim_we,
      input bim_idx,
      input bim_ctr,
      input tage_we,
      input tage_idx,
      input tage_entry,
      input ind_we,
      input ind_idx,
      input ind_entry
  );
endinterface
