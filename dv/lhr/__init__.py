# Tychy-LHR verification
