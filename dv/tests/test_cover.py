"""Top-level runs for corners that the other tests leave to chance."""

from conftest import BUILD, case_spec
from test_top import seed_args, simulate

BURST_BYTES = 16 * 32


def test_slverr_last_output_write(bench, make_case, tb_seed, sim_timeout):
    """SLVERR on the last output burst with write responses in order.

    The error comes back with the command's last response, the latest point
    at which an error can reach the sequencer, and must still give an
    AXI_ERROR record and a clean next command.
    """
    name = "mulrelin_l1"
    binary = bench("default")
    case_dir = make_case(name, tb_seed)
    first = case_spec(name)["sets"][0]
    bursts = 2 * first["l"] * (4 << first["logn"]) // BURST_BYTES
    log = BUILD / "tb_default" / f"slverr_last_output_write_s{tb_seed}.log"
    plusargs = ["+test=slverr_output_write", f"+case={case_dir}", f"+err_after={bursts}",
                "+blat_min=1", "+blat_max=1"]
    simulate(binary, log, plusargs + seed_args(tb_seed), sim_timeout)
