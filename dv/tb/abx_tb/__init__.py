from .env import Env, TestFailure, bring_up, okay_rows, seed_from_env
from .memory import Latency
