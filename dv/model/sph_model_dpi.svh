// Reference model imports, for inclusion inside a module or package
import "DPI-C" function void sph_model_init(input int num_agents);
import "DPI-C" function longint sph_model_word(input longint line, input longint version, input int word);
import "DPI-C" function void sph_model_set_state(input int agent, input longint line, input int state);
import "DPI-C" function longint sph_model_store(input int agent, input longint line);
import "DPI-C" function void sph_model_check_data(input int agent, input longint line, input longint version);
import "DPI-C" function void sph_model_mem_write(input longint line, input longint version);
import "DPI-C" function void sph_model_mem_line(input longint line, input bit [511:0] data);
import "DPI-C" function longint sph_model_current(input longint line);
import "DPI-C" function longint sph_model_mem_version(input longint line);
import "DPI-C" function longint sph_model_line_word(input longint line, input longint version, input int word);
import "DPI-C" function longint sph_model_identify(input longint line, input bit [511:0] data);
import "DPI-C" function void sph_model_protect(input longint line, input longint mask);
import "DPI-C" function int sph_model_atomic_begin(input longint line, input int op, input int wide, input int unit,
                                                   input longint operand, input longint compare);
import "DPI-C" function int sph_model_atomic(input int agent, input longint line, input int handle,
                                             input bit [511:0] data);
import "DPI-C" function int sph_model_io_write_begin(input longint line, input longint strobe, input bit [511:0] data);
import "DPI-C" function void sph_model_io_write_done(input longint line, input int handle);
import "DPI-C" function longint sph_model_io_read_begin(input longint line);
import "DPI-C" function int sph_model_io_read_check(input longint line, input longint first, input int id,
                                                    input longint mask, input bit [511:0] data);
import "DPI-C" function int sph_model_errors();
import "DPI-C" function void sph_model_report();
import "DPI-C" function int sph_model_check_idle();
import "DPI-C" function int sph_model_state(input int agent, input longint line);
import "DPI-C" function int sph_model_holders(input longint line);
import "DPI-C" function void sph_home_config(input int num_trackers, input int slot_base, input int done_base,
                                             input int num_ids, input int pointer_mode, input int max_pointers);
import "DPI-C" function void sph_home_tick(input longint cycle);
import "DPI-C" function void sph_home_request(input int agent, input int txn, input int op, input longint line);
import "DPI-C" function void sph_home_evict(input int agent, input longint line);
import "DPI-C" function void sph_home_drop_ack(input int agent, input longint line);
import "DPI-C" function void sph_home_snoop(input int dst, input int hid, input int op, input longint line);
import "DPI-C" function void sph_home_answer(input int agent, input int hid, input int kind, input int state);
import "DPI-C" function void sph_home_completion(input int agent, input int txn, input int kind, input int state,
                                                 input longint line);
import "DPI-C" function void sph_home_done_ack(input int agent, input int txn);
import "DPI-C" function void sph_home_sf_begin();
import "DPI-C" function int sph_home_sf_entry(input longint line, input int bank, input int way, input int kind,
                                              input int owner_valid, input int owner, input longint sharers,
                                              input int count);
import "DPI-C" function int sph_home_sf_end();
import "DPI-C" function int sph_home_errors();
import "DPI-C" function void sph_home_report();
import "DPI-C" function void sph_home_geometry(input int slice_bits);
import "DPI-C" function void sph_home_sf_retired(input int set);
import "DPI-C" function void sph_home_allow_recover_line(input longint line);
import "DPI-C" function void sph_home_allow_recover_set(input int set);
import "DPI-C" function int sph_home_recovers(input longint line);
import "DPI-C" function void sph_home_expect_stray(input int agent, input longint line);
import "DPI-C" function void sph_home_cover_config(input int ways, input int slots);
import "DPI-C" function int sph_home_cover_sample(output int op, output int found, output int outcome);
import "DPI-C" function int sph_home_cover_events();
import "DPI-C" function int sph_home_io_begin(input longint line, input int write, input longint mask);
import "DPI-C" function void sph_home_io_data(input longint line, input int id, input int handle);
import "DPI-C" function void sph_home_io_end(input longint line, input int id);
import "DPI-C" function void sph_home_io_stash(input longint line, input int id, input int target);
import "DPI-C" function int sph_home_io_partial(input longint line, input int id);
import "DPI-C" function int sph_home_stash_snoop(input int dst, input int hid, input longint line);
import "DPI-C" function void sph_home_stash_answer(input int agent, input int hid, input int accepted, input int state);
import "DPI-C" function void sph_home_stash_fill(input int agent, input int hid, input longint line);
import "DPI-C" function void sph_home_stash_done(input int agent, input longint line);
import "DPI-C" function int sph_home_stash_sample(output int outcome, output int first_phase);
import "DPI-C" function longint sph_model_stash_fill(input int agent, input longint line, input bit [511:0] data);
import "DPI-C" function void sph_model_stash_counts(output int accepted, output int declined, output int dropped);
import "DPI-C" function void sph_model_stash_clear();
