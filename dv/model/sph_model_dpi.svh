// Reference model imports, for inclusion inside a module or package
import "DPI-C" function void sph_model_init(input int num_agents);
import "DPI-C" function longint sph_model_word(input longint line, input longint version, input int word);
import "DPI-C" function void sph_model_set_state(input int agent, input longint line, input int state);
import "DPI-C" function longint sph_model_store(input int agent, input longint line);
import "DPI-C" function void sph_model_check_data(input int agent, input longint line, input longint version);
import "DPI-C" function void sph_model_mem_write(input longint line, input longint version);
import "DPI-C" function int sph_model_errors();
import "DPI-C" function void sph_model_report();
import "DPI-C" function int sph_model_check_idle();
import "DPI-C" function int sph_model_state(input int agent, input longint line);
import "DPI-C" function int sph_model_holders(input longint line);
