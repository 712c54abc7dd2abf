-f rtl/migrate/migrate.f
rtl/bank/bt_bank_pkg.sv
rtl/bank/bt_bank_inq.sv
rtl/bank/bt_bank_drain.sv
rtl/bank/bt_bank_replay.sv
rtl/bank/bt_bank_egress.sv
rtl/bank/bt_bank_place.sv
rtl/bank/bt_bank_rows.sv
rtl/bank/bt_bank_arrays.sv
rtl/bank/bt_snoopf.sv
rtl/bank/bt_mshr.sv
rtl/bank/bt_bank_refetch.sv
rtl/bank/bt_bank_data.sv
rtl/bank/bt_bank_select.sv
rtl/bank/bt_bank_stages.sv
rtl/bank/bt_bank_candidates.sv
rtl/bank/bt_bank_match.sv
rtl/bank/bt_bank_victim.sv
rtl/bank/bt_bank_step.sv
rtl/bank/bt_bank_complete.sv
rtl/bank/bt_bank_request.sv
rtl/bank/bt_bank_migration.sv
rtl/bank/bt_bank_lookup.sv
rtl/bank/bt_bank_flow_if.sv
rtl/bank/bt_bank_outcome.sv
rtl/bank/bt_bank_decide.sv
rtl/bank/bt_bank_decision.sv
rtl/bank/bt_bank_migrate.sv
rtl/bank/bt_bank_read_errors.sv
rtl/bank/bt_bank_pipe.sv
rtl/bank/bt_bank_errors.sv
rtl/ecc/bt_ecc_scrub.sv
rtl/bank/bt_bank_reports.sv
rtl/bank/bt_bank_power.sv
rtl/bank/bt_bank_activity.sv
rtl/bank/bt_bank.sv
rtl/bank/bt_bank_checker.sv
rtl/bank/bt_bank_copy_checker.sv
rtl/bank/bt_bank_bind.sv
rtl/bank/bt_bank_inq_checker.sv
rtl/bank/bt_bank_inq_bind.sv
rtl/bank/bt_bank_replay_checker.sv
rtl/bank/bt_bank_replay_bind.sv
rtl/bank/bt_mshr_checker.sv
rtl/bank/bt_mshr_bind.sv
rtl/bank/bt_bank_place_checker.sv
rtl/bank/bt_bank_place_bind.sv
rtl/bank/bt_bank_cover.sv
rtl/bank/bt_bank_decision_cover.sv
rtl/bank/bt_bank_cover_bind.sv
