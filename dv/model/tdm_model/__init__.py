# Teesdale-MIMO reference model
from .fixed import rnd, fl, sat, usat, cmul, cmulc, rsqrt, rsqrt_full, RSQRT_ROM
from .constellation import (NAMES, PAM_SIZE, BITS, SCALE_Q16, SCALE_SQ_Q16, map_bits,
                            demap_symbols, modulate, code_of)
from .job import Job, Config
from . import bittrue, stimulus
from .bittrue import (qr, lll, prepare, frontend, stage, search, llr, detect_re, QrState,
                      PrbState, SearchResult, LlrResult, ReResult)
from . import stream, transaction
from .transaction import PrbInput, Record, run_job, input_beats
