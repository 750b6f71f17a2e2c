// test selection by name
task automatic run_test(string name, longint unsigned seed);
  sea_tb_env env;
  sea_test_base test;
  env = new(seed);
  case (name)
    "smoke": begin
      sea_test_smoke t = new(env);
      test = t;
    end
    // the d build mixes device memory lines of both biases into the random suite
    "rnd_coherence": begin
      if (sea_tb_cfg::device_mem) begin
        sea_test_dmixed #(sea_test_rnd_coherence) t = new(env, name);
        test = t;
      end else begin
        sea_test_rnd_coherence t = new(env);
        test = t;
      end
    end
    "perf_prefetch": begin
      sea_test_perf_prefetch t = new(env);
      test = t;
    end
    "rnd_coherence_pf": begin
      if (sea_tb_cfg::device_mem) begin
        sea_test_dmixed #(sea_test_rnd_coherence_pf) t = new(env, name);
        test = t;
      end else begin
        sea_test_rnd_coherence_pf t = new(env);
        test = t;
      end
    end
    "dir_hints": begin
      sea_test_dir_hints t = new(env);
      test = t;
    end
    "dir_stride_engine": begin
      sea_test_dir_stride_engine t = new(env);
      test = t;
    end
    "dir_walker_bounds": begin
      sea_test_dir_walker_bounds t = new(env);
      test = t;
    end
    "dir_prefetch_store_snoop": begin
      sea_test_dir_prefetch_store_snoop t = new(env);
      test = t;
    end
    "dir_pf_counts": begin
      sea_test_dir_pf_counts t = new(env);
      test = t;
    end
    "dir_prefetch_yield": begin
      sea_test_dir_prefetch_yield t = new(env);
      test = t;
    end
    "dir_snoop_before_grant": begin
      sea_test_dir_snoop_before_grant t = new(env);
      test = t;
    end
    "dir_snoop_victim": begin
      sea_test_dir_snoop_victim t = new(env);
      test = t;
    end
    "dir_same_line_two_ports": begin
      sea_test_dir_same_line_two_ports t = new(env);
      test = t;
    end
    "dir_port_order": begin
      sea_test_dir_port_order t = new(env);
      test = t;
    end
    "dir_atomic_contention": begin
      sea_test_dir_atomic_contention t = new(env);
      test = t;
    end
    "dir_hot_bank": begin
      sea_test_dir_hot_bank t = new(env);
      test = t;
    end
    "dir_full_bank_fairness": begin
      sea_test_dir_full_bank_fairness t = new(env);
      test = t;
    end
    "dir_poison_reload": begin
      sea_test_dir_poison_reload t = new(env);
      test = t;
    end
    "dir_reset_midtraffic": begin
      sea_test_dir_reset_midtraffic t = new(env);
      test = t;
    end
    "dir_snoop_burst": begin
      sea_test_dir_snoop_burst t = new(env);
      test = t;
    end
    "dir_ecc_inject": begin
      sea_test_dir_ecc_inject t = new(env);
      test = t;
    end
    "dir_dirty_victim_dbe": begin
      sea_test_dir_dirty_victim_dbe t = new(env);
      test = t;
    end
    "dir_store_replay_order": begin
      sea_test_dir_store_replay_order t = new(env);
      test = t;
    end
    "dir_rmw_evict": begin
      sea_test_dir_rmw_evict t = new(env);
      test = t;
    end
    "dir_stale_grant_pending": begin
      sea_test_dir_stale_grant_pending t = new(env);
      test = t;
    end
    "dir_tag_dbe_dirty": begin
      sea_test_dir_tag_dbe_dirty t = new(env);
      test = t;
    end
    "dir_snoop_flood": begin
      sea_test_dir_snoop_flood t = new(env);
      test = t;
    end
    "dir_store_reject_order": begin
      sea_test_dir_store_reject_order t = new(env);
      test = t;
    end
    "dir_scrub_evict": begin
      sea_test_dir_scrub_evict t = new(env);
      test = t;
    end
    "dir_grant_pending_retry": begin
      sea_test_dir_grant_pending_retry t = new(env);
      test = t;
    end
    "dir_snoop_dirty_burst": begin
      sea_test_dir_snoop_dirty_burst t = new(env);
      test = t;
    end
    "dir_parked_snoop_wait_list": begin
      sea_test_dir_parked_snoop_wait_list t = new(env);
      test = t;
    end
    "dir_read_pass": begin
      sea_test_dir_read_pass t = new(env);
      test = t;
    end
    "dir_reset_first_access": begin
      sea_test_dir_reset_first_access t = new(env);
      test = t;
    end
    "dir_axi_errors": begin
      sea_test_dir_axi_errors t = new(env);
      test = t;
    end
    "dir_atomics": begin
      sea_test_dir_atomics t = new(env);
      test = t;
    end
    "dir_axi_bursts": begin
      sea_test_dir_axi_bursts_order t = new(env);
      test = t;
    end
    "dir_apb_regs": begin
      sea_test_dir_apb_regs t = new(env);
      test = t;
    end
    "rnd_reset": begin
      sea_test_rnd_reset t = new(env);
      test = t;
    end
    "dir_link_credits": begin
      sea_test_dir_link_credits_all t = new(env);
      test = t;
    end
    "rnd_stress": begin
      if (sea_tb_cfg::device_mem) begin
        sea_test_dmixed #(sea_test_rnd_stress) t = new(env, name);
        test = t;
      end else begin
        sea_test_rnd_stress t = new(env);
        test = t;
      end
    end
    "dir_write_merge": begin
      sea_test_dir_write_merge t = new(env);
      test = t;
    end
    "dir_error_log": begin
      sea_test_dir_error_log t = new(env);
      test = t;
    end
    "dir_err_burst": begin
      sea_test_dir_err_burst t = new(env);
      test = t;
    end
    "dir_retry": begin
      sea_test_dir_retry t = new(env);
      test = t;
    end
    "dir_upgrade_invalidated": begin
      sea_test_dir_upgrade_invalidated t = new(env);
      test = t;
    end
    "dir_maint_range": begin
      sea_test_dir_maint_range t = new(env);
      test = t;
    end
    "dir_maint_setway": begin
      sea_test_dir_maint_setway t = new(env);
      test = t;
    end
    "dir_maint_inv_dirty": begin
      sea_test_dir_maint_inv_dirty t = new(env);
      test = t;
    end
    "rnd_maint": begin
      if (sea_tb_cfg::device_mem) begin
        sea_test_rnd_dmaint t = new(env);
        test = t;
      end else begin
      sea_test_rnd_maint t = new(env);
      test = t;
    end
    end
    "rnd_flush_atomics": begin
      sea_test_rnd_flush_atomics t = new(env);
      test = t;
    end
    "rnd_ecc": begin
      sea_test_rnd_ecc t = new(env);
      test = t;
    end
    "perf_hit_rate": begin
      sea_test_perf_hit_rate t = new(env);
      test = t;
    end
    "perf_stream_miss", "perf_stream_m8", "perf_stream_b8m8", "perf_stream_b8p8m8": begin
      sea_test_perf_stream t = new(env);
      t.figure_name = name.substr(5, name.len() - 1);
      test = t;
    end
    "dir_host_bias_grant": begin
      sea_test_dir_host_bias_grant t = new(env);
      test = t;
    end
    "dir_flip_device_recall": begin
      sea_test_dir_flip_device_recall t = new(env);
      test = t;
    end
    "dir_flip_host_misses": begin
      sea_test_dir_flip_host_misses t = new(env);
      test = t;
    end
    "dir_flip_parking": begin
      sea_test_dir_flip_parking t = new(env);
      test = t;
    end
    "dir_victim_hostwr": begin
      sea_test_dir_victim_hostwr t = new(env);
      test = t;
    end
    "dir_bias_ack_overtake": begin
      sea_test_dir_bias_ack_overtake t = new(env);
      test = t;
    end
    "dir_hostwr_victim_order": begin
      sea_test_dir_hostwr_victim_order t = new(env);
      test = t;
    end
    "dir_devmem_errors": begin
      sea_test_dir_devmem_errors t = new(env);
      test = t;
    end
    "dr03": begin
      sea_test_dr03 t = new(env);
      test = t;
    end
    "dr04": begin
      sea_test_dr04 t = new(env);
      test = t;
    end
    "dr06": begin
      sea_test_dr06 t = new(env);
      test = t;
    end
    "dr12": begin
      sea_test_dr12 t = new(env);
      test = t;
    end
    "rnd_bias": begin
      sea_test_rnd_bias t = new(env);
      test = t;
    end
    "dir_stage": begin
      sea_test_dir_stage t = new(env);
      test = t;
    end
    "rnd_dmix": begin
      sea_test_rnd_dmix t = new(env);
      test = t;
    end
    "perf_flip_bound": begin
      sea_test_perf_flip_bound t = new(env);
      test = t;
    end
    "dir_snoop_poison": begin
      sea_test_dir_snoop_poison t = new(env);
      test = t;
    end
    "dir_tag_syndrome": begin
      sea_test_dir_tag_syndrome t = new(env);
      test = t;
    end
    "dir_atomic_decerr_stall": begin
      sea_test_dir_atomic_decerr_stall t = new(env);
      test = t;
    end
    "dir_upgrade_no_mshr": begin
      sea_test_dir_upgrade_no_mshr t = new(env);
      test = t;
    end
    "dir_fill_store_stream": begin
      sea_test_dir_fill_store_stream t = new(env);
      test = t;
    end
    "dir_snoop_answer_hold": begin
      sea_test_dir_snoop_answer_hold t = new(env);
      test = t;
    end
    "dir_dev_window_end": begin
      sea_test_dir_dev_window_end t = new(env);
      test = t;
    end
    "dir_dev_window_host": begin
      sea_test_dir_dev_window_host t = new(env);
      test = t;
    end
    "dir_bias_base": begin
      sea_test_dir_bias_base t = new(env);
      test = t;
    end
    "dir_maint_devmem": begin
      sea_test_dir_maint_devmem t = new(env);
      test = t;
    end
    "dir_maint_flip": begin
      sea_test_dir_maint_flip t = new(env);
      test = t;
    end
    "dir_walker_host_bias": begin
      sea_test_dir_walker_host_bias t = new(env);
      test = t;
    end
    "dir_store_stream_reuse": begin
      sea_test_dir_fill_store_stream t = new(env);
      t.stores_per_line = 1;
      t.test_name = name;
      test = t;
    end
    "dir_bias_error_page": begin
      sea_test_dir_bias_error_page t = new(env);
      test = t;
    end
    "dir_flip_table_error": begin
      sea_test_dir_flip_table_error t = new(env);
      test = t;
    end
    "dir_flip_errors": begin
      sea_test_dir_flip_errors t = new(env);
      test = t;
    end
    "dir_flip_held_upgrade": begin
      sea_test_dir_flip_held_upgrade t = new(env);
      test = t;
    end
    "dir_reset_devmem": begin
      sea_test_dir_reset_devmem t = new(env);
      test = t;
    end
    "dir_host_data_stray": begin
      sea_test_dir_host_data_stray t = new(env);
      test = t;
    end
    "dir_upgrade_shared": begin
      sea_test_dir_upgrade_shared t = new(env);
      test = t;
    end
    "dir_clean_victim_dbe": begin
      sea_test_dir_clean_victim_dbe t = new(env);
      test = t;
    end
    "dir_walker_poison": begin
      sea_test_dir_walker_poison t = new(env);
      test = t;
    end
    "dir_reset_link_reset": begin
      sea_test_dir_reset_link_reset t = new(env);
      test = t;
    end
    "dir_home_stray": begin
      sea_test_dir_home_stray t = new(env);
      test = t;
    end
    "dir_err_overflow": begin
      sea_test_dir_err_overflow t = new(env);
      test = t;
    end
    "dir_flip_same_page": begin
      sea_test_dir_flip_same_page t = new(env);
      test = t;
    end
    "dir_flip_same_bias": begin
      sea_test_dir_flip_same_bias t = new(env);
      test = t;
    end
    "dir_walker_devmem_probe": begin
      sea_test_dir_walker_devmem_probe t = new(env);
      test = t;
    end
    "dir_snoop_device_victim": begin
      sea_test_dir_snoop_device_victim t = new(env);
      test = t;
    end
    "dir_snoop_entry_stale": begin
      sea_test_dir_snoop_entry_stale t = new(env);
      test = t;
    end
    "dir_reset_devmem_host": begin
      sea_test_dir_reset_devmem_host t = new(env);
      test = t;
    end
    "rnd_reset_dev": begin
      sea_test_rnd_reset_dev t = new(env);
      test = t;
    end
    "dir_maint_flip_bound": begin
      sea_test_dir_maint_flip_bound t = new(env);
      test = t;
    end
    "dir_ops_closure": begin
      sea_test_dir_ops_closure t = new(env);
      test = t;
    end
    "dir_maint_flips": begin
      sea_test_dir_maint_flips t = new(env);
      test = t;
    end
    "perf_hit_rate_stores": begin
      sea_test_perf_hit_rate_stores t = new(env);
      test = t;
    end
    "dir_flip_failed_home": begin
      sea_test_dir_flip_failed_home t = new(env);
      test = t;
    end
    "dir_flip_waiter_same_bias": begin
      sea_test_dir_flip_waiter_same_bias t = new(env);
      test = t;
    end
    "dir_flip_held_upgrade_sweep": begin
      sea_test_dir_flip_held_upgrade_sweep t = new(env);
      test = t;
    end
    "dir_flip_held_hit": begin
      sea_test_dir_flip_held_hit t = new(env);
      test = t;
    end
    "dir_wrap_line_once": begin
      sea_test_dir_wrap_line_once t = new(env);
      test = t;
    end
    "dir_store_stream_one_bank": begin
      sea_test_dir_store_stream_one_bank t = new(env);
      test = t;
    end
    "dir_upgrade_count": begin
      sea_test_dir_upgrade_count t = new(env);
      test = t;
    end
    "dir_prefetch_e_store": begin
      sea_test_dir_prefetch_e_store t = new(env);
      test = t;
    end
    "dir_inject_rewrite": begin
      sea_test_dir_inject_rewrite t = new(env);
      test = t;
    end
    "dir_inject_rewrite_bank": begin
      sea_test_dir_inject_rewrite t = new(env);
      t.other_bank_only = 1'b1;
      test = t;
    end
    "dir_tag_ce_pair": begin
      sea_test_dir_tag_ce_pair t = new(env);
      test = t;
    end
    "dir_tag_ce_fill": begin
      sea_test_dir_tag_ce_fill t = new(env);
      test = t;
    end
    "dir_tag_ce_all_ways": begin
      sea_test_dir_tag_ce_all_ways t = new(env);
      test = t;
    end
    "dir_flip_failed_miss": begin
      sea_test_dir_flip_failed_miss t = new(env);
      test = t;
    end
    "dir_flip_same_bias_wait": begin
      sea_test_dir_flip_same_bias_wait t = new(env);
      test = t;
    end
    "dir_snoop_device_fill": begin
      sea_test_dir_snoop_device_fill t = new(env);
      test = t;
    end
    "dir_snoop_install_cancel": begin
      sea_test_dir_snoop_install_cancel t = new(env);
      test = t;
    end
    "dir_snoop_victim_reuse": begin
      sea_test_dir_snoop_victim_reuse t = new(env);
      test = t;
    end
    "dir_flip_drain_victim": begin
      sea_test_dir_flip_drain_victim t = new(env);
      test = t;
    end
    "dir_flip_drain_upgrade": begin
      sea_test_dir_flip_drain_upgrade t = new(env);
      test = t;
    end
    "dir_host_flip_wait": begin
      sea_test_dir_host_flip_wait t = new(env);
      test = t;
    end
    default: begin
      sea_tb_report::error("top", $sformatf("unknown test %s", name));
      return;
    end
  endcase
  test.run();
endtask
