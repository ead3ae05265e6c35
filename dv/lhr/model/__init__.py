# Tychy-LHR reference model
