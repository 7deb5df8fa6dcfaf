from .env import Testbench
from .links import EEP, EOP, LinkBank
from .scoreboard import Scoreboard
